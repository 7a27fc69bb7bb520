// bnf_regs_cnt: performance counters of the register file (0x0904 .. 0x097C).
//
// Function: CYCLES (64 bits, split into two 32-bit halves with a registered carry), PHY_WORDS
//   and PHY_PAUSE per channel, DEC_TIER per tier and DEC_UNCORR count events; the min-sum edge
//   counters are passed through from the decoder. perf_clear zeroes every counter. The counters
//   wrap. The per-die counts are in bnf_regs_die.
// Read port: rd_addr is the APB byte address; rd_hit and rd_data are combinational (the
//   register file registers them in the APB setup phase). rd_lo_strobe (a read of CYCLES_LO in
//   its access phase) snapshots the high half, so CYCLES_LO then CYCLES_HI reads one value.
// Latency: an event pulse shows in the counter the next cycle.
`include "bnf_assert.vh"

module bnf_regs_cnt #(
    parameter integer NUM_CH = 8
) (
    // clock and reset
    input  wire              clk,
    input  wire              rst_n,
    // control
    input  wire              perf_clear,
    // event inputs
    input  wire [NUM_CH-1:0] ph_perf_word,
    input  wire [      31:0] ms_edges_used,
    input  wire [      31:0] ms_edges_offered,
    input  wire [       3:0] rc_ev_tier,
    input  wire              rc_ev_uncorr,
    input  wire [NUM_CH-1:0] ph_pause,
    // read port
    input  wire [      15:0] rd_addr,
    input  wire              rd_lo_strobe,
    output reg               rd_hit,
    output reg  [      31:0] rd_data,
    // cycle count for the error-log time stamp
    output wire [      31:0] cycles_lo
);

  localparam integer NUM_TIERS = 4;
  // Byte offsets of the counter registers (the Registers page)
  localparam [15:0] A_CYCLES_LO = 16'h0904;
  localparam [15:0] A_CYCLES_HI = 16'h0908;
  localparam [15:0] A_PHY_WORDS = 16'h0910;
  localparam [15:0] A_MS_USED = 16'h0940;
  localparam [15:0] A_MS_OFFERED = 16'h0944;
  localparam [15:0] A_DEC_TIER = 16'h0948;
  localparam [15:0] A_DEC_UNCORR = 16'h0958;
  localparam [15:0] A_PHY_PAUSE = 16'h0960;
  localparam [31:0] ONE32 = 32'd1;

  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 1 && NUM_CH <= 8)

  reg  [            31:0] pc_cyc_lo_q;
  reg  [            31:0] pc_cyc_hi_q;
  reg  [            31:0] pc_cyc_hi_snap_q;
  reg                     pc_cyc_carry_q;
  wire [   NUM_CH*32-1:0] pc_phy_words_q;
  wire [NUM_TIERS*32-1:0] pc_tier_q;
  reg  [            31:0] pc_uncorr_q;
  wire [   NUM_CH*32-1:0] pc_phy_pause_q;


  // CYCLES: the carry into the high half is registered from the low half's all-ones state, so
  // neither half has a 64-bit carry chain; the high half steps in the cycle the low half wraps.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_cyc_lo_q    <= 32'd0;
      pc_cyc_hi_q    <= 32'd0;
      pc_cyc_carry_q <= 1'b0;
    end else if (perf_clear) begin
      pc_cyc_lo_q    <= 32'd0;
      pc_cyc_hi_q    <= 32'd0;
      pc_cyc_carry_q <= 1'b0;
    end else begin
      pc_cyc_lo_q    <= pc_cyc_lo_q + ONE32;
      pc_cyc_carry_q <= (pc_cyc_lo_q == 32'hFFFF_FFFE);
      if (pc_cyc_carry_q) begin
        pc_cyc_hi_q <= pc_cyc_hi_q + ONE32;
      end
    end
  end

  // Snapshot of the high half taken when the low half is read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_cyc_hi_snap_q <= 32'd0;
    end else if (rd_lo_strobe) begin
      pc_cyc_hi_snap_q <= pc_cyc_hi_q;
    end
  end

  // Event counters (wrap), one register per channel and per tier.
  genvar gc;
  genvar gt;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_phy
      reg [31:0] cnt_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q <= 32'd0;
        end else if (perf_clear) begin
          cnt_q <= 32'd0;
        end else if (ph_perf_word[gc]) begin
          cnt_q <= cnt_q + ONE32;
        end
      end
      assign pc_phy_words_q[gc*32+:32] = cnt_q;
    end
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_pause
      reg [31:0] cnt_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q <= 32'd0;
        end else if (perf_clear) begin
          cnt_q <= 32'd0;
        end else if (ph_pause[gc]) begin
          cnt_q <= cnt_q + ONE32;
        end
      end
      assign pc_phy_pause_q[gc*32+:32] = cnt_q;
    end
    for (gt = 0; gt < NUM_TIERS; gt = gt + 1) begin : g_tier
      reg [31:0] cnt_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q <= 32'd0;
        end else if (perf_clear) begin
          cnt_q <= 32'd0;
        end else if (rc_ev_tier[gt]) begin
          cnt_q <= cnt_q + ONE32;
        end
      end
      assign pc_tier_q[gt*32+:32] = cnt_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_uncorr_q <= 32'd0;
    end else if (perf_clear) begin
      pc_uncorr_q <= 32'd0;
    end else if (rc_ev_uncorr) begin
      pc_uncorr_q <= pc_uncorr_q + ONE32;
    end
  end

  // Read decode over 0x0904 .. 0x097C.
  always @* begin : p_loop3
    integer i;
    rd_hit  = 1'b0;
    rd_data = 32'd0;
    case (rd_addr)
      A_CYCLES_LO: begin
        rd_hit  = 1'b1;
        rd_data = pc_cyc_lo_q;
      end
      A_CYCLES_HI: begin
        rd_hit  = 1'b1;
        rd_data = pc_cyc_hi_snap_q;
      end
      A_MS_USED: begin
        rd_hit  = 1'b1;
        rd_data = ms_edges_used;
      end
      A_MS_OFFERED: begin
        rd_hit  = 1'b1;
        rd_data = ms_edges_offered;
      end
      A_DEC_UNCORR: begin
        rd_hit  = 1'b1;
        rd_data = pc_uncorr_q;
      end
      default: begin
        rd_hit  = 1'b0;
        rd_data = 32'd0;
      end
    endcase
    for (i = 0; i < NUM_CH; i = i + 1) begin
      if (rd_addr == A_PHY_WORDS + 16'd4 * i[15:0]) begin
        rd_hit  = 1'b1;
        rd_data = pc_phy_words_q[i*32+:32];
      end
    end
    for (i = 0; i < NUM_TIERS; i = i + 1) begin
      if (rd_addr == A_DEC_TIER + 16'd4 * i[15:0]) begin
        rd_hit  = 1'b1;
        rd_data = pc_tier_q[i*32+:32];
      end
    end
    for (i = 0; i < NUM_CH; i = i + 1) begin
      if (rd_addr == A_PHY_PAUSE + 16'd4 * i[15:0]) begin
        rd_hit  = 1'b1;
        rd_data = pc_phy_pause_q[i*32+:32];
      end
    end
  end

  assign cycles_lo = pc_cyc_lo_q;

endmodule
