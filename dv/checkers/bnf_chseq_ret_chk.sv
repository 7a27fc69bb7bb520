// bnf_chseq_ret_chk: bound checker of bnf_chseq_ret (return routing).
//
// Checks that every PHY adapter return finds its route entry (a SYNC the head sync entry of its
// die, a status byte a byte entry, a CRC verdict a CRC entry), that a SYNC and a status byte
// never arrive in one cycle, and that each return is routed to exactly one engine.
module bnf_chseq_ret_chk #(
    parameter int NENG = 8,
    parameter int EW   = 3,
    parameter int CE_W = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic            ph_st_valid,
    input logic            ph_sync_valid,
    input logic [CE_W-1:0] ph_sync_ce,
    input logic            ph_crc_valid,
    input logic            rt_rd_valid,
    input logic            rt_head_sync,
    input logic [  EW-1:0] rt_head_eng,
    input logic            rc_rd_valid,
    input logic [NENG-1:0] e_ev_sync,
    input logic [NENG-1:0] e_ev_st,
    input logic [NENG-1:0] e_ev_crc
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_sync_routed :
  assert property (@(posedge clk) disable iff (chk_off)
      ph_sync_valid |-> rt_rd_valid && rt_head_sync && (rt_head_eng[EW-1:1] == ph_sync_ce))
  else chk_fail($sformatf("%m: SYNC of die %0d without its route entry", ph_sync_ce));

  a_st_routed :
  assert property (@(posedge clk) disable iff (chk_off)
      ph_st_valid |-> rt_rd_valid && !rt_head_sync)
  else chk_fail($sformatf("%m: status byte without its route entry"));

  a_crc_routed :
  assert property (@(posedge clk) disable iff (chk_off) ph_crc_valid |-> rc_rd_valid)
  else chk_fail($sformatf("%m: CRC verdict without its route entry"));

  a_returns_apart :
  assert property (@(posedge clk) disable iff (chk_off) !(ph_sync_valid && ph_st_valid))
  else chk_fail($sformatf("%m: SYNC and status byte in one cycle"));

  a_events_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      e_ev_sync
  ) && $onehot0(
      e_ev_st
  ) && $onehot0(
      e_ev_crc
  ) && (ph_sync_valid == (e_ev_sync != '0)) && (ph_st_valid == (e_ev_st != '0)) &&
      (ph_crc_valid == (e_ev_crc != '0)))
  else chk_fail($sformatf("%m: a return routed to no engine or to several"));

endmodule

bind bnf_chseq_ret bnf_chseq_ret_chk #(
    .NENG(NENG),
    .EW  (EW),
    .CE_W(CE_W)
) u_bnf_chseq_ret_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ph_st_valid  (ph_st_valid),
    .ph_sync_valid(ph_sync_valid),
    .ph_sync_ce   (ph_sync_ce),
    .ph_crc_valid (ph_crc_valid),
    .rt_rd_valid  (rt_rd_valid),
    .rt_head_sync (rt_head_sync),
    .rt_head_eng  (rt_head_eng),
    .rc_rd_valid  (rc_rd_valid),
    .e_ev_sync    (e_ev_sync),
    .e_ev_st      (e_ev_st),
    .e_ev_crc     (e_ev_crc)
);
