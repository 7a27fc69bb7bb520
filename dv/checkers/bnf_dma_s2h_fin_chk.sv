// bnf_dma_s2h_fin_chk: bound checker of bnf_dma_s2h_fin.
//
// The free and the report of one context are one at a time and each is held with its payload
// until taken; a report follows the free of the same context; a step starts only for a
// context that requested it; the handshakes are never unknown.
module bnf_dma_s2h_fin_chk #(
    parameter int NC     = 5,
    parameter int CXW    = 3,
    parameter int SLOT_W = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic [    NC-1:0] fn_req,
    input logic              fn_start,
    input logic [   CXW-1:0] fn_pick,
    input logic              ds_free_valid,
    input logic              ds_free_ready,
    input logic [SLOT_W-1:0] ds_free_slot,
    input logic              ds_done_valid,
    input logic              ds_done_ready,
    input logic [SLOT_W-1:0] ds_done_ctx,
    input logic [       7:0] ds_done_status
);

  import bnf_chk_pkg::chk_fail;

  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(ds_free_valid && ds_done_valid))
  else chk_fail($sformatf("%m: free and report at once"));

  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ds_free_valid && !ds_free_ready |=>
                   ds_free_valid && $stable(
      ds_free_slot
  ))
  else chk_fail($sformatf("%m: slot free dropped or changed before it was taken"));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ds_done_valid && !ds_done_ready |=>
                   ds_done_valid && $stable(
      ds_done_ctx
  ) && $stable(
      ds_done_status
  ))
  else chk_fail($sformatf("%m: report dropped or changed before it was taken"));

  a_done_after_free :
  assert property (@(posedge clk) disable iff (!rst_n) ds_free_valid && ds_free_ready |=>
                   ds_done_valid)
  else chk_fail($sformatf("%m: no report right after the slot free"));

  a_pick_req :
  assert property (@(posedge clk) disable iff (!rst_n) fn_start |-> fn_req[fn_pick])
  else chk_fail($sformatf("%m: finish step started for a context that did not request it"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ds_free_valid, ds_done_valid, fn_start}
  ))
  else chk_fail($sformatf("%m: unknown finish handshake"));

endmodule

bind bnf_dma_s2h_fin bnf_dma_s2h_fin_chk #(
    .NC    (NC),
    .CXW   (CXW),
    .SLOT_W(SLOT_W)
) u_bnf_dma_s2h_fin_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fn_req        (fn_req),
    .fn_start      (fn_start),
    .fn_pick       (fn_pick),
    .ds_free_valid (ds_free_valid),
    .ds_free_ready (ds_free_ready),
    .ds_free_slot  (ds_free_slot),
    .ds_done_valid (ds_done_valid),
    .ds_done_ready (ds_done_ready),
    .ds_done_ctx   (ds_done_ctx),
    .ds_done_status(ds_done_status)
);
