// bnf_regs_die: per-die counters and state of the register file (DIE_ERR[d] at 0xA00 + 4d,
// DIE_SUSP[d] at 0xB00 + 4d, DIE_STATE[d] at 0xC00 + 4d; the Registers page).
//
// Function: DIE_ERR holds four saturating 8-bit counts per die (program fails, erase fails,
//   uncorrectable codewords, time-outs) fed by qm_cnt_*; DIE_SUSP two saturating 16-bit counts
//   (suspends that held the program or erase, suspends that found it already finished) fed by
//   sd_perf_susp_*; DIE_STATE reads the sequencers' live die state (cs_die_state, die d in
//   [d*16 +: 16]). perf_clear zeroes the counts.
// Read port: rd_addr is the APB address of the setup phase; rd_hit and rd_data are
//   combinational (registered by bnf_regs). The die index is address bits [7:2] and the group
//   bits [15:8], so the read is a die-select multiplexer and a three-way group select.
// Latency: a counted event shows two cycles after its pulse (registered, then the saturating
//   increment).
`include "bnf_assert.vh"

module bnf_regs_die #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4
) (
    // clock and reset
    input  wire                                  clk,
    input  wire                                  rst_n,
    // control
    input  wire                                  perf_clear,
    // die error events from the queue manager
    input  wire                                  qm_cnt_valid,
    input  wire [$clog2(NUM_CH*DIES_PER_CH)-1:0] qm_cnt_die,
    input  wire [                           1:0] qm_cnt_kind,
    // suspend events from the die scheduler
    input  wire                                  sd_perf_susp_valid,
    input  wire [$clog2(NUM_CH*DIES_PER_CH)-1:0] sd_perf_susp_die,
    input  wire                                  sd_perf_susp_cross,
    // die state from the channel sequencers
    input  wire [     NUM_CH*DIES_PER_CH*16-1:0] cs_die_state,
    // read port
    input  wire [                          15:0] rd_addr,
    output reg                                   rd_hit,
    output reg  [                          31:0] rd_data
);

  localparam integer NUM_DIES = NUM_CH * DIES_PER_CH;
  localparam integer DIE_W = $clog2(NUM_DIES);
  localparam integer IDX_W = 6;
  localparam integer STATE_W = 12;
  // Register groups (address bits [15:8]; the Registers page)
  localparam [7:0] G_DIE_ERR = 8'h0A;
  localparam [7:0] G_DIE_SUSP = 8'h0B;
  localparam [7:0] G_DIE_STATE = 8'h0C;
  localparam [7:0] SAT8 = 8'hFF;
  localparam [15:0] SAT16 = 16'hFFFF;

  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 1 && NUM_CH <= 8)
  `BNF_ELAB_CHECK(g_chk_dies, NUM_DIES >= 2 && NUM_DIES <= 64)

  wire [NUM_DIES*32-1:0] dc_die_err_q;
  wire [NUM_DIES*32-1:0] dc_die_susp_q;
  reg                    dc_err_vld_q;
  reg  [      DIE_W-1:0] dc_err_die_q;
  reg  [            1:0] dc_err_kind_q;
  reg                    dc_susp_vld_q;
  reg  [      DIE_W-1:0] dc_susp_die_q;
  reg                    dc_susp_cross_q;

  // ---------------------------------------------------------------------------------------------
  // Event registers
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_err_vld_q  <= 1'b0;
      dc_susp_vld_q <= 1'b0;
    end else begin
      dc_err_vld_q  <= qm_cnt_valid && ({1'b0, qm_cnt_die} < NUM_DIES[DIE_W:0]);
      dc_susp_vld_q <= sd_perf_susp_valid && ({1'b0, sd_perf_susp_die} < NUM_DIES[DIE_W:0]);
    end
  end

  always @(posedge clk) begin
    if (qm_cnt_valid) begin
      dc_err_die_q  <= qm_cnt_die;
      dc_err_kind_q <= qm_cnt_kind;
    end
  end

  always @(posedge clk) begin
    if (sd_perf_susp_valid) begin
      dc_susp_die_q   <= sd_perf_susp_die;
      dc_susp_cross_q <= sd_perf_susp_cross;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-die counts: four saturating bytes (DIE_ERR), two saturating halves (DIE_SUSP)
  // ---------------------------------------------------------------------------------------------
  genvar gd;
  generate
    for (gd = 0; gd < NUM_DIES; gd = gd + 1) begin : g_die
      reg  [31:0] err_q;
      reg  [31:0] susp_q;
      wire [ 7:0] err_sel;
      wire        err_hit;
      wire [15:0] susp_sel;
      wire        susp_hit;

      assign err_sel  = err_q[dc_err_kind_q*8+:8];
      assign err_hit  = dc_err_vld_q && (dc_err_die_q == gd[DIE_W-1:0]) && (err_sel != SAT8);
      assign susp_sel = dc_susp_cross_q ? susp_q[31:16] : susp_q[15:0];
      assign susp_hit = dc_susp_vld_q && (dc_susp_die_q == gd[DIE_W-1:0]) && (susp_sel != SAT16);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          err_q <= 32'd0;
        end else if (perf_clear) begin
          err_q <= 32'd0;
        end else if (err_hit) begin
          err_q[dc_err_kind_q*8+:8] <= err_sel + 8'd1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          susp_q <= 32'd0;
        end else if (perf_clear) begin
          susp_q <= 32'd0;
        end else if (susp_hit && dc_susp_cross_q) begin
          susp_q[31:16] <= susp_sel + 16'd1;
        end else if (susp_hit) begin
          susp_q[15:0] <= susp_sel + 16'd1;
        end
      end

      assign dc_die_err_q[gd*32+:32]  = err_q;
      assign dc_die_susp_q[gd*32+:32] = susp_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Read decode over 0x0A00 .. 0x0CFF
  // ---------------------------------------------------------------------------------------------
  wire [IDX_W-1:0] dc_idx;
  wire             dc_idx_ok;
  reg  [     31:0] dc_err_word;
  reg  [     31:0] dc_susp_word;
  reg  [     31:0] dc_state_word;

  assign dc_idx    = rd_addr[7:2];
  assign dc_idx_ok = ({1'b0, dc_idx} < NUM_DIES[IDX_W:0]);

  // Die select of each group (index-addressed multiplexers).
  always @* begin : p_rd_sel
    integer i;
    dc_err_word   = 32'd0;
    dc_susp_word  = 32'd0;
    dc_state_word = 32'd0;
    for (i = 0; i < NUM_DIES; i = i + 1) begin
      if (dc_idx == i[IDX_W-1:0]) begin
        dc_err_word   = dc_die_err_q[i*32+:32];
        dc_susp_word  = dc_die_susp_q[i*32+:32];
        dc_state_word = {{(32 - STATE_W) {1'b0}}, cs_die_state[i*16+:STATE_W]};
      end
    end
  end

  // Group select.
  always @* begin
    rd_hit  = 1'b0;
    rd_data = 32'd0;
    if (dc_idx_ok) begin
      case (rd_addr[15:8])
        G_DIE_ERR: begin
          rd_hit  = 1'b1;
          rd_data = dc_err_word;
        end
        G_DIE_SUSP: begin
          rd_hit  = 1'b1;
          rd_data = dc_susp_word;
        end
        G_DIE_STATE: begin
          rd_hit  = 1'b1;
          rd_data = dc_state_word;
        end
        default: begin
          rd_hit  = 1'b0;
          rd_data = 32'd0;
        end
      endcase
    end
  end

  // State bits [15:12] are zero by definition (the Interfaces page) and not read; address bits
  // [1:0] are zero (word-aligned) and not decoded.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, cs_die_state, rd_addr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
