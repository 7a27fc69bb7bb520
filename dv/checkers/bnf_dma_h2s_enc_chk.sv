// bnf_dma_h2s_enc_chk: bound checker of bnf_dma_h2s_enc.
//
// A sector enters the job FIFO only while it has room; the encoder job and the staged report
// are held with their payload until taken; an enc_done matches exactly one outstanding encode
// (one-hot hit) and never finds none; the outstanding table and the FIFO never overflow; the
// handshakes are never unknown.
module bnf_dma_h2s_enc_chk #(
    parameter int NUM_TAGS  = 64,
    parameter int BUF_SLOTS = 128
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ef_push,
    input logic                         ef_ready,
    input logic                         ef_load,
    input logic                         eo_any_free,
    input logic [                  3:0] eo_hit,
    input logic                         enc_job_valid,
    input logic                         enc_job_ready,
    input logic [$clog2(BUF_SLOTS)-1:0] enc_job_slot,
    input logic [ $clog2(NUM_TAGS)-1:0] enc_job_tag,
    input logic                         enc_done_valid,
    input logic                         enc_done_ready,
    input logic                         dh_stg_valid,
    input logic                         dh_stg_ready,
    input logic [ $clog2(NUM_TAGS)-1:0] dh_stg_tag,
    input logic [                  2:0] dh_stg_cw,
    input logic [$clog2(BUF_SLOTS)-1:0] dh_stg_slot,
    input logic                         dh_stg_err
);

  import bnf_chk_pkg::chk_fail;

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) ef_push |-> ef_ready)
  else chk_fail($sformatf("%m: sector pushed into a full encoder job FIFO"));

  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) ef_load |-> eo_any_free)
  else chk_fail($sformatf("%m: encoder job loaded with no outstanding entry free"));

  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) enc_done_valid && enc_done_ready |-> $onehot(
      eo_hit
  ))
  else chk_fail($sformatf("%m: enc_done matches %b outstanding encodes", eo_hit));

  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) enc_job_valid && !enc_job_ready |=>
                   enc_job_valid && $stable(
      enc_job_slot
  ) && $stable(
      enc_job_tag
  ))
  else chk_fail($sformatf("%m: encoder job dropped or changed before it was taken"));

  a_stg_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dh_stg_valid && !dh_stg_ready |=>
                   dh_stg_valid && $stable(
      {dh_stg_tag, dh_stg_cw, dh_stg_slot, dh_stg_err}
  ))
  else chk_fail($sformatf("%m: staged report dropped or changed before it was taken"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {enc_job_valid, dh_stg_valid, enc_done_ready, ef_ready}
  ))
  else chk_fail($sformatf("%m: unknown encoder job or report handshake"));

endmodule

bind bnf_dma_h2s_enc bnf_dma_h2s_enc_chk #(
    .NUM_TAGS (NUM_TAGS),
    .BUF_SLOTS(BUF_SLOTS)
) u_bnf_dma_h2s_enc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ef_push       (ef_push),
    .ef_ready      (ef_ready),
    .ef_load       (ef_load),
    .eo_any_free   (eo_any_free),
    .eo_hit        (eo_hit),
    .enc_job_valid (enc_job_valid),
    .enc_job_ready (enc_job_ready),
    .enc_job_slot  (enc_job_slot),
    .enc_job_tag   (enc_job_tag),
    .enc_done_valid(enc_done_valid),
    .enc_done_ready(enc_done_ready),
    .dh_stg_valid  (dh_stg_valid),
    .dh_stg_ready  (dh_stg_ready),
    .dh_stg_tag    (dh_stg_tag),
    .dh_stg_cw     (dh_stg_cw),
    .dh_stg_slot   (dh_stg_slot),
    .dh_stg_err    (dh_stg_err)
);
