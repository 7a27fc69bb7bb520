// bnf_dma_h2s_xor_chk: bound checker of the stripe side of bnf_dma_h2s (the Cross-die XOR
// parity page, "Ordering and flow control").
//
// The context readout request is held with its payload until taken and comes only from a
// parity record that has passed its count check, while the other record is not an older,
// unsettled member of the same context; no member word goes to the context store while the
// other record is an older parity program of its context that has not cleared it; the
// STRIPE_INCOMPLETE mark of a staging report only comes with err; the events are never
// unknown.
module bnf_dma_h2s_xor_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dh_xr_req_valid,
    input logic       dh_xr_req_ready,
    input logic [3:0] dh_xr_req_ctx,
    input logic [2:0] dh_xr_req_sec,
    input logic       xr_rec_q,
    input logic [1:0] jr_go_q,
    input logic [1:0] jr_is_par,
    input logic [1:0] jr_is_mem,
    input logic [1:0] jr_older_q,
    input logic [1:0] jr_xclr_q,
    input logic [1:0] dh_xrec_live,
    input logic [7:0] dh_xrec_ctx,
    input logic       dh_xa_valid,
    input logic       ws_rec_q,
    input logic       dh_stg_valid,
    input logic       dh_stg_err,
    input logic       dh_stg_sinc,
    input logic       dh_xe_staged,
    input logic       dh_xe_mfail,
    input logic [1:0] dh_xe_clear
);

  import bnf_chk_pkg::chk_fail;

  function automatic logic [3:0] f_ctx(input logic r);
    f_ctx = r ? dh_xrec_ctx[7:4] : dh_xrec_ctx[3:0];
  endfunction

  a_xr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dh_xr_req_valid && !dh_xr_req_ready |=>
                   dh_xr_req_valid && $stable(
      {dh_xr_req_ctx, dh_xr_req_sec}
  ))
  else chk_fail($sformatf("%m: context readout request dropped or changed before it was taken"));

  a_xr_parity :
  assert property (@(posedge clk) disable iff (!rst_n) dh_xr_req_valid |->
                   jr_is_par[xr_rec_q] && jr_go_q[xr_rec_q])
  else chk_fail($sformatf("%m: context readout request from a record that is no checked parity"));

  a_xr_wait :
  assert property (@(posedge clk) disable iff (!rst_n) dh_xr_req_valid |->
                   !(jr_older_q[xr_rec_q] && dh_xrec_live[!xr_rec_q] && jr_is_mem[!xr_rec_q] &&
                     (f_ctx(
      !xr_rec_q
  ) == f_ctx(
      xr_rec_q
  ))))
  else chk_fail($sformatf("%m: context read while an older member of the context is unsettled"));

  a_xa_wait :
  assert property (@(posedge clk) disable iff (!rst_n) dh_xa_valid |->
                   jr_is_mem[ws_rec_q] && !(jr_older_q[ws_rec_q] && dh_xrec_live[!ws_rec_q] &&
                     jr_is_par[!ws_rec_q] && !jr_xclr_q[!ws_rec_q] &&
                     (f_ctx(
      !ws_rec_q
  ) == f_ctx(
      ws_rec_q
  ))))
  else chk_fail($sformatf("%m: member word accumulated before the older parity's readout"));

  a_sinc_err :
  assert property (@(posedge clk) disable iff (!rst_n) dh_stg_valid && dh_stg_sinc |-> dh_stg_err)
  else chk_fail($sformatf("%m: stripe-incomplete mark on a good staging report"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dh_xr_req_valid, dh_xa_valid, dh_xe_staged, dh_xe_mfail, dh_xe_clear}
  ))
  else chk_fail($sformatf("%m: unknown stripe handshake or event"));

endmodule

bind bnf_dma_h2s bnf_dma_h2s_xor_chk u_bnf_dma_h2s_xor_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dh_xr_req_valid(dh_xr_req_valid),
    .dh_xr_req_ready(dh_xr_req_ready),
    .dh_xr_req_ctx  (dh_xr_req_ctx),
    .dh_xr_req_sec  (dh_xr_req_sec),
    .xr_rec_q       (xr_rec_q),
    .jr_go_q        (jr_go_q),
    .jr_is_par      (jr_is_par),
    .jr_is_mem      (jr_is_mem),
    .jr_older_q     (jr_older_q),
    .jr_xclr_q      (jr_xclr_q),
    .dh_xrec_live   (dh_xrec_live),
    .dh_xrec_ctx    (dh_xrec_ctx),
    .dh_xa_valid    (dh_xa_valid),
    .ws_rec_q       (ws_rec_q),
    .dh_stg_valid   (dh_stg_valid),
    .dh_stg_err     (dh_stg_err),
    .dh_stg_sinc    (dh_stg_sinc),
    .dh_xe_staged   (dh_xe_staged),
    .dh_xe_mfail    (dh_xe_mfail),
    .dh_xe_clear    (dh_xe_clear)
);
