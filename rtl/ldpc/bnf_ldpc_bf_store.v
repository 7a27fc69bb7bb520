// bnf_ldpc_bf_store: one codeword buffer of the bit-flip decoder (Bit-flip decoder page).
//
// Function: the buffer's syndrome (bnf_ldpc_bf_syn, BR_MAX x Z_MAX flops), its zero detect
//   (bnf_or_tree) and its hard-bit RAM (bnf_ram_2p, BC_MAX x Z_MAX). The owner, the ingest
//   (own_ig) or the decode engine (own_dc), drives the syndrome commit lanes and the RAM write
//   port; only the decode engine reads the RAM. The ingest's LANES commit lanes are widened to
//   the four lanes of the syndrome store. clear empties the syndrome for a new job.
// Latency: RAM read one cycle; syndrome commit at the end of the commit cycle; zero detect the
//   bnf_or_tree latency after zd_req.
// Handshakes: none (the owner's pulses and enables); the owners never overlap.
`include "bnf_assert.vh"

module bnf_ldpc_bf_store #(
    parameter integer Z_MAX  = 128,
    parameter integer BC_MAX = 144,
    parameter integer BR_MAX = 14,
    parameter integer LANES  = 4
) (
    // clock and reset
    input  wire                            clk,
    input  wire                            rst_n,
    // owner and clear
    input  wire                            own_ig,
    input  wire                            own_dc,
    input  wire                            clear,
    // ingest: syndrome commit lanes and hard-bit write
    input  wire [               LANES-1:0] ig_cm_valid,
    input  wire [LANES*$clog2(BR_MAX)-1:0] ig_cm_row,
    input  wire [         LANES*Z_MAX-1:0] ig_cm_vec,
    input  wire                            ig_wr_en,
    input  wire [      $clog2(BC_MAX)-1:0] ig_wr_addr,
    input  wire [               Z_MAX-1:0] ig_wr_data,
    // decode engine: syndrome commit lanes, row read, hard-bit write and read
    input  wire [                     3:0] ps_cm_valid,
    input  wire [    4*$clog2(BR_MAX)-1:0] ps_cm_row,
    input  wire [             4*Z_MAX-1:0] ps_cm_vec,
    input  wire [LANES*$clog2(BR_MAX)-1:0] sr_row,
    output wire [         LANES*Z_MAX-1:0] sr_vec,
    input  wire                            ps_wr_en,
    input  wire [      $clog2(BC_MAX)-1:0] ps_wr_addr,
    input  wire [               Z_MAX-1:0] ps_wr_data,
    input  wire                            dc_rd_en,
    input  wire [      $clog2(BC_MAX)-1:0] dc_rd_addr,
    output wire [               Z_MAX-1:0] dc_rd_data,
    // syndrome and its zero detect
    output wire [        BR_MAX*Z_MAX-1:0] syn,
    input  wire                            zd_req,
    output wire                            zd_valid,
    output wire                            zd_nonzero
);

  localparam integer ROW_W = $clog2(BR_MAX);
  localparam integer CIRC_MAX = 4;
  localparam integer SYN_W = BR_MAX * Z_MAX;

  `BNF_ELAB_CHECK(g_chk_lanes, LANES == 1 || LANES == CIRC_MAX)

  // Ingest commit lanes widened to the CIRC_MAX lanes of the syndrome store.
  wire [      CIRC_MAX-1:0] bs_ig_valid;
  wire [CIRC_MAX*ROW_W-1:0] bs_ig_row;
  wire [CIRC_MAX*Z_MAX-1:0] bs_ig_vec;

  generate
    if (LANES == CIRC_MAX) begin : g_ig_full
      assign bs_ig_valid = ig_cm_valid;
      assign bs_ig_row   = ig_cm_row;
      assign bs_ig_vec   = ig_cm_vec;
    end else begin : g_ig_one
      assign bs_ig_valid = {{(CIRC_MAX - LANES) {1'b0}}, ig_cm_valid};
      assign bs_ig_row   = {{((CIRC_MAX - LANES) * ROW_W) {1'b0}}, ig_cm_row};
      assign bs_ig_vec   = {{((CIRC_MAX - LANES) * Z_MAX) {1'b0}}, ig_cm_vec};
    end
  endgenerate

  // The owner's commit lanes.
  wire [      CIRC_MAX-1:0] bs_cm_valid;
  wire [CIRC_MAX*ROW_W-1:0] bs_cm_row;
  wire [CIRC_MAX*Z_MAX-1:0] bs_cm_vec;

  assign bs_cm_valid = own_ig ? bs_ig_valid : (own_dc ? ps_cm_valid : {CIRC_MAX{1'b0}});
  assign bs_cm_row   = own_ig ? bs_ig_row : ps_cm_row;
  assign bs_cm_vec   = own_ig ? bs_ig_vec : ps_cm_vec;

  bnf_ldpc_bf_syn #(
      .Z_MAX (Z_MAX),
      .BR_MAX(BR_MAX),
      .LANES (LANES)
  ) u_syn (
      .clk     (clk),
      .clear   (clear),
      .cm_valid(bs_cm_valid),
      .cm_row  (bs_cm_row),
      .cm_vec  (bs_cm_vec),
      .rd_row  (sr_row),
      .rd_vec  (sr_vec),
      .syn     (syn)
  );

  bnf_or_tree #(
      .W    (SYN_W),
      .FANIN(16)
  ) u_zero (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (zd_req),
      .din      (syn),
      .out_valid(zd_valid),
      .dout     (zd_nonzero)
  );

  // Hard bits: the ingest writes each column once; the decode engine reads them for its passes
  // and the write-back and writes the flipped columns back.
  wire                      bs_wr_en;
  wire [$clog2(BC_MAX)-1:0] bs_wr_addr;
  wire [         Z_MAX-1:0] bs_wr_data;

  assign bs_wr_en   = own_ig ? ig_wr_en : (own_dc && ps_wr_en);
  assign bs_wr_addr = own_ig ? ig_wr_addr : ps_wr_addr;
  assign bs_wr_data = own_ig ? ig_wr_data : ps_wr_data;

  bnf_ram_2p #(
      .WIDTH(Z_MAX),
      .DEPTH(BC_MAX)
  ) u_hard (
      .clk    (clk),
      .wr_en  (bs_wr_en),
      .wr_addr(bs_wr_addr),
      .wr_data(bs_wr_data),
      .rd_en  (own_dc && dc_rd_en),
      .rd_addr(dc_rd_addr),
      .rd_data(dc_rd_data)
  );

endmodule
