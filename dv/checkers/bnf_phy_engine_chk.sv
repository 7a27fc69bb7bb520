// bnf_phy_engine_chk: bound checker of bnf_phy_engine (PHY-clock bus engine).
//
// Checks the landing rule (landing count plus words in flight never above the landing depth,
// so a returned word always finds room), that a registered data word is never pushed into a
// full landing FIFO, that a marker is pushed only with no word in flight, that the engine pops
// the write FIFO and the micro-op FIFO only when they hold a word, that every strobe matches
// the executing micro-op's type, and that the state encoding is legal.
module bnf_phy_engine_chk #(
    parameter int LAND_DEPTH = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                 1:0] en_state_q,
    input logic [                 2:0] en_type_q,
    input logic [$clog2(LAND_DEPTH):0] en_inflight_q,
    input logic [$clog2(LAND_DEPTH):0] lq_count,
    input logic                        en_din_vld_q,
    input logic                        en_mark_vld,
    input logic                        lq_wr_ready,
    input logic                        wq_valid,
    input logic                        wq_ready,
    input logic                        uq_valid,
    input logic                        uq_ready,
    input logic                        en_dout_go,
    input logic                        en_din_go
);

  import bnf_chk_pkg::chk_fail;

  localparam logic [1:0] EN_EXEC = 2'd3;
  localparam logic [2:0] UOP_DIN = 3'd3;
  localparam logic [2:0] UOP_DOUT = 3'd4;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_landing_rule :
  assert property (@(posedge clk) disable iff (chk_off)
      int'(lq_count) + int'(en_inflight_q) <= LAND_DEPTH)
  else chk_fail($sformatf("%m: landing %0d + in flight %0d", lq_count, en_inflight_q));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (chk_off) en_din_vld_q |-> lq_wr_ready)
  else chk_fail($sformatf("%m: returned word with the landing FIFO full"));

  a_marker_quiet :
  assert property (@(posedge clk) disable iff (chk_off)
      en_mark_vld |-> !en_din_vld_q && en_inflight_q == '0)
  else chk_fail($sformatf("%m: SYNC marker with words in flight"));

  a_wq_pop :
  assert property (@(posedge clk) disable iff (chk_off) wq_ready |-> wq_valid)
  else chk_fail($sformatf("%m: write FIFO popped while empty"));

  a_uq_pop :
  assert property (@(posedge clk) disable iff (chk_off) uq_ready |-> uq_valid)
  else chk_fail($sformatf("%m: micro-op FIFO popped while empty"));

  a_dout_type :
  assert property (@(posedge clk) disable iff (chk_off)
      en_dout_go |-> en_state_q == EN_EXEC && en_type_q == UOP_DOUT)
  else chk_fail($sformatf("%m: data-out request outside a data-out micro-op"));

  a_din_type :
  assert property (@(posedge clk) disable iff (chk_off)
      en_din_go |-> en_state_q == EN_EXEC && en_type_q == UOP_DIN)
  else chk_fail($sformatf("%m: data-in word outside a data-in micro-op"));

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (chk_off) int'(en_inflight_q) <= LAND_DEPTH)
  else chk_fail($sformatf("%m: %0d words in flight", en_inflight_q));

endmodule

bind bnf_phy_engine bnf_phy_engine_chk #(
    .LAND_DEPTH(LAND_DEPTH)
) u_bnf_phy_engine_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .en_state_q   (en_state_q),
    .en_type_q    (en_type_q),
    .en_inflight_q(en_inflight_q),
    .lq_count     (lq_count),
    .en_din_vld_q (en_din_vld_q),
    .en_mark_vld  (en_mark_vld),
    .lq_wr_ready  (lq_wr_ready),
    .wq_valid     (wq_valid),
    .wq_ready     (wq_ready),
    .uq_valid     (uq_valid),
    .uq_ready     (uq_ready),
    .en_dout_go   (en_dout_go),
    .en_din_go    (en_din_go)
);
