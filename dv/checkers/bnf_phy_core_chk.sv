// bnf_phy_core_chk: bound checker of bnf_phy_core (micro-op intake, free port, perf pulse).
//
// Checks that an accepted micro-op enters the micro-op FIFO and, for a data micro-op, exactly
// one job FIFO in the same cycle; that the free port serves program slots before sequencer
// releases and holds its payload until ready; and that the data-word carry stays small (the
// PHY moves at most one word per PHY cycle).
module bnf_phy_core_chk #(
    parameter int SLOT_W = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic              cs_uop_valid,
    input logic              cs_uop_ready,
    input logic              uf_valid,
    input logic              uf_ready,
    input logic              in_is_din_slot,
    input logic              in_is_dout,
    input logic              wj_wr_ready,
    input logic              rj_wr_ready,
    input logic              ph_free_valid,
    input logic              ph_free_ready,
    input logic [SLOT_W-1:0] ph_free_slot,
    input logic              wp_free_valid,
    input logic              cs_free_ready,
    input logic [       2:0] pc_pend_q
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_intake_all :
  assert property (@(posedge clk) disable iff (chk_off)
      cs_uop_valid && cs_uop_ready |-> uf_valid && uf_ready &&
      (!in_is_din_slot || wj_wr_ready) && (!in_is_dout || rj_wr_ready))
  else chk_fail($sformatf("%m: micro-op accepted without room in its FIFOs"));

  a_free_order :
  assert property (@(posedge clk) disable iff (chk_off) cs_free_ready |-> !wp_free_valid)
  else chk_fail($sformatf("%m: sequencer release served before a program slot"));

  a_free_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ph_free_valid && !ph_free_ready |=> ph_free_valid && $stable(
      ph_free_slot
  ))
  else chk_fail($sformatf("%m: free changed before ph_free_ready"));

  a_perf_carry :
  assert property (@(posedge clk) disable iff (chk_off) pc_pend_q < 3'd4)
  else chk_fail($sformatf("%m: data-word pulse carry %0d", pc_pend_q));

endmodule

bind bnf_phy_core bnf_phy_core_chk #(
    .SLOT_W(SLOT_W)
) u_bnf_phy_core_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cs_uop_valid  (cs_uop_valid),
    .cs_uop_ready  (cs_uop_ready),
    .uf_valid      (uf_valid),
    .uf_ready      (uf_ready),
    .in_is_din_slot(in_is_din_slot),
    .in_is_dout    (in_is_dout),
    .wj_wr_ready   (wj_wr_ready),
    .rj_wr_ready   (rj_wr_ready),
    .ph_free_valid (ph_free_valid),
    .ph_free_ready (ph_free_ready),
    .ph_free_slot  (ph_free_slot),
    .wp_free_valid (wp_free_valid),
    .cs_free_ready (cs_free_ready),
    .pc_pend_q     (pc_pend_q)
);
