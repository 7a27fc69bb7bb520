// bnf_rcv_rpt_chk: bound checker of bnf_rcv_rpt.
//
// Checks that the queue is read only when it has an entry, that frees and the report are held
// with their payload until ready, that all owned slots are freed before the report, that a
// context closes only when the report register loads, and that the tier events are one-hot.
module bnf_rcv_rpt_chk #(
    parameter int CTX_W = 7,
    parameter int TAG_W = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic             q_valid,
    input logic             q_pop,
    input logic             cl_en,
    input logic             rp_load,
    input logic             fr_valid,
    input logic             fr_ready,
    input logic [CTX_W-1:0] fr_slot,
    input logic             rc_cw_valid,
    input logic             rc_cw_ready,
    input logic [TAG_W-1:0] rc_cw_tag,
    input logic [      2:0] rc_cw_cw,
    input logic [      7:0] rc_cw_status,
    input logic [      2:0] rc_cw_tier,
    input logic [      5:0] rc_cw_iter,
    input logic [     15:0] rc_cw_flips,
    input logic [      3:0] rc_cw_retry,
    input logic             rc_cw_crc_err,
    input logic [      3:0] rc_ev_tier
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_pop :
  assert property (@(posedge clk) disable iff (chk_off) q_pop |-> q_valid)
  else chk_fail($sformatf("%m: queue read while empty"));

  a_free_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      fr_valid && !fr_ready |=> fr_valid && $stable(
      fr_slot
  ))
  else chk_fail($sformatf("%m: free dropped or changed before ready"));

  a_cw_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rc_cw_valid && !rc_cw_ready |=> rc_cw_valid && $stable(
      {rc_cw_tag, rc_cw_cw, rc_cw_status,
      rc_cw_tier, rc_cw_iter, rc_cw_flips, rc_cw_retry, rc_cw_crc_err}
  ))
  else chk_fail($sformatf("%m: rc_cw dropped or changed before ready"));

  a_free_first :
  assert property (@(posedge clk) disable iff (chk_off) !(fr_valid && rc_cw_valid))
  else chk_fail($sformatf("%m: report offered while a slot is still to be freed"));

  a_close :
  assert property (@(posedge clk) disable iff (chk_off) cl_en == rp_load)
  else chk_fail($sformatf("%m: context closed apart from the report load"));

  a_ev_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(rc_ev_tier))
  else chk_fail($sformatf("%m: several tier events at once"));

endmodule

bind bnf_rcv_rpt bnf_rcv_rpt_chk #(
    .CTX_W(CTX_W),
    .TAG_W(TAG_W)
) u_bnf_rcv_rpt_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .q_valid      (q_valid),
    .q_pop        (q_pop),
    .cl_en        (cl_en),
    .rp_load      (rp_load),
    .fr_valid     (fr_valid),
    .fr_ready     (fr_ready),
    .fr_slot      (fr_slot),
    .rc_cw_valid  (rc_cw_valid),
    .rc_cw_ready  (rc_cw_ready),
    .rc_cw_tag    (rc_cw_tag),
    .rc_cw_cw     (rc_cw_cw),
    .rc_cw_status (rc_cw_status),
    .rc_cw_tier   (rc_cw_tier),
    .rc_cw_iter   (rc_cw_iter),
    .rc_cw_flips  (rc_cw_flips),
    .rc_cw_retry  (rc_cw_retry),
    .rc_cw_crc_err(rc_cw_crc_err),
    .rc_ev_tier   (rc_ev_tier)
);
