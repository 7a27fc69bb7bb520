// bnf_ldpc_ms_load: LLR stream ingest into a context's posterior banks.
//
// Function: after ld_go (job accepted for context ld_go_ctx, N_b = ld_go_n_b) the loader takes
//   one block column per sc_llr beat, column 0 first. Each bit k arrives as {sign, mag[1:0]} in
//   sc_llr_data[3k+2:3k]; the posterior is +/- cfg_ms_hard_mag for a hard job (sign only) or
//   +/- cfg_ms_soft_mag[mag] for a soft job, sign 1 negative, both as latched at ld_go (a
//   register write during the load does not reach the job). The converted column is registered
//   and written into bank (context, column mod CPC) at column / CPC in the next cycle.
// Handshake: sc_llr_ready is high while loading (the bank write port is the loader's alone then,
//   so it never stalls); the beat of column N_b - 1 ends the load (sc_llr_last is expected there,
//   checked by the bound checker). ld_done pulses with the last column's bank write.
// Abort: ld_cut (the loading job was aborted) turns the rest of the load into a drain: beats
//   are still taken up to column N_b - 1, so that the next job never sees them, but no bank is
//   written and no ld_done is given; ld_busy stays high until the last beat's write stage.
// Latency: beat in t, bank write in t + 1.
`include "bnf_assert.vh"

module bnf_ldpc_ms_load #(
    parameter integer Z_MAX  = 128,
    parameter integer BC_MAX = 144,
    parameter integer CPC    = 2
) (
    // clock and reset
    input  wire                            clk,
    input  wire                            rst_n,
    // start
    input  wire                            ld_go,
    input  wire                            ld_go_ctx,
    input  wire                            ld_go_soft,
    input  wire [                     9:0] ld_go_n_b,
    // abort of the loading job, and loader activity
    input  wire                            ld_cut,
    output wire                            ld_busy,
    // LLR stream
    input  wire                            sc_llr_valid,
    output wire                            sc_llr_ready,
    input  wire [             Z_MAX*3-1:0] sc_llr_data,
    input  wire                            sc_llr_last,
    // configuration
    input  wire [                     6:0] cfg_ms_hard_mag,
    input  wire [                    27:0] cfg_ms_soft_mag,
    // bank write
    output wire                            ld_en,
    output wire                            ld_ctx,
    output wire                            ld_lane,
    output wire [$clog2(BC_MAX / CPC)-1:0] ld_addr,
    output wire [             Z_MAX*8-1:0] ld_data,
    output wire                            ld_done,
    output wire                            ld_done_ctx
);

  localparam integer COLW = $clog2(BC_MAX);
  localparam integer PW = 8;
  localparam integer MAGW = 7;

  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)

  reg                 ld_act_q;
  reg                 ld_drop_q;
  reg                 ld_ctx_q;
  // Magnitude table of the job: the four soft magnitudes, or the hard magnitude four times.
  reg  [  4*MAGW-1:0] ld_mag_tab_q;
  reg  [    COLW-1:0] ld_col_q;
  reg  [    COLW-1:0] ld_last_col_q;
  reg                 ld_w_v_q;
  reg                 ld_w_last_q;
  reg  [    COLW-1:0] ld_w_col_q;
  reg  [Z_MAX*PW-1:0] ld_w_data_q;
  wire                ld_beat;
  wire                ld_beat_last;

  assign sc_llr_ready = ld_act_q;
  assign ld_beat      = sc_llr_valid && ld_act_q;
  assign ld_beat_last = ld_beat && (ld_col_q == ld_last_col_q);

  // Load sequencing: column counter from 0 to N_b - 1.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_act_q <= 1'b0;
      ld_col_q <= {COLW{1'b0}};
    end else if (ld_go) begin
      ld_act_q <= 1'b1;
      ld_col_q <= {COLW{1'b0}};
    end else if (ld_beat) begin
      ld_act_q <= !ld_beat_last;
      ld_col_q <= ld_col_q + 1'b1;
    end
  end

  // Drain of an aborted job: set by the cut, cleared by the next job's start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_drop_q <= 1'b0;
    end else if (ld_go) begin
      ld_drop_q <= 1'b0;
    end else if (ld_cut) begin
      ld_drop_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ld_go) begin
      ld_ctx_q      <= ld_go_ctx;
      ld_mag_tab_q  <= ld_go_soft ? cfg_ms_soft_mag : {4{cfg_ms_hard_mag}};
      ld_last_col_q <= ld_go_n_b[COLW-1:0] - 1'b1;
    end
  end

  // Conversion of one column.
  wire [Z_MAX*PW-1:0] ld_conv;
  genvar k;
  generate
    for (k = 0; k < Z_MAX; k = k + 1) begin : g_bit
      wire            ld_sign;
      wire [     1:0] ld_mi;
      wire [MAGW-1:0] ld_mag;
      assign ld_sign = sc_llr_data[3*k+2];
      assign ld_mi = sc_llr_data[3*k+:2];
      assign ld_mag = ld_mag_tab_q[ld_mi*MAGW+:MAGW];
      assign ld_conv[k*PW+:PW] = ld_sign ? (8'd0 - {1'b0, ld_mag}) : {1'b0, ld_mag};
    end
  endgenerate

  // Write stage.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_w_v_q    <= 1'b0;
      ld_w_last_q <= 1'b0;
    end else begin
      ld_w_v_q    <= ld_beat;
      ld_w_last_q <= ld_beat_last;
    end
  end

  always @(posedge clk) begin
    if (ld_beat) begin
      ld_w_col_q  <= ld_col_q;
      ld_w_data_q <= ld_conv;
    end
  end

  assign ld_en       = ld_w_v_q && !ld_drop_q;
  assign ld_ctx      = ld_ctx_q;
  assign ld_lane     = (CPC > 1) ? ld_w_col_q[0] : 1'b0;
  assign ld_addr     = ld_w_col_q[COLW-1:CPC-1];
  assign ld_data     = ld_w_data_q;
  assign ld_done     = ld_w_v_q && ld_w_last_q && !ld_drop_q;
  assign ld_busy     = ld_act_q || ld_w_v_q;
  assign ld_done_ctx = ld_ctx_q;

  // sc_llr_last is checked against the column count by the bound checker.
  wire ld_unused;
  assign ld_unused = ^{sc_llr_last, ld_go_n_b};

endmodule
