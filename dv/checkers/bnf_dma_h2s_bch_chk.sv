// bnf_dma_h2s_bch_chk: bound checker of bnf_dma_h2s_bch.
//
// A BCH parity of t > 0 is taken in the cycle the encoder offers it (never overrun) and only
// for a recorded sector; a sector is recorded only while no other one's parity writes are
// pending; a parity write is offered only for a recorded sector and stays stable until taken;
// the encoder job is pushed only with room in the job FIFO; the handshakes are never unknown.
module bnf_dma_h2s_bch_chk #(
    parameter int AXI_DW    = 128,
    parameter int T_MAX     = 8,
    parameter int WORD_W    = 8,
    parameter int BUF_SLOTS = 128
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         be_par_valid,
    input logic                         be_par_ready,
    input logic [$clog2(T_MAX + 1)-1:0] be_par_t,
    input logic                         pr_record,
    input logic                         pr_valid_q,
    input logic                         pr_have_q,
    input logic                         pw_valid,
    input logic                         pw_ready,
    input logic [$clog2(BUF_SLOTS)-1:0] pw_slot,
    input logic [           WORD_W-1:0] pw_word,
    input logic [           AXI_DW-1:0] pw_data,
    input logic                         pw_push,
    input logic                         ef_ready
);

  import bnf_chk_pkg::chk_fail;

  a_par_taken :
  assert property (@(posedge clk) disable iff (!rst_n) be_par_valid |-> be_par_ready)
  else chk_fail($sformatf("%m: BCH parity (t = %0d) not taken when offered", be_par_t));

  a_par_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_par_valid && (be_par_t != 0) |-> pr_valid_q && !pr_have_q)
  else chk_fail($sformatf("%m: BCH parity of t = %0d without a recorded sector", be_par_t));

  a_record_free :
  assert property (@(posedge clk) disable iff (!rst_n) pr_record |-> !pr_valid_q)
  else chk_fail($sformatf("%m: sector recorded while the previous parity writes are pending"));

  a_pw_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) pw_valid |-> pr_valid_q && pr_have_q)
  else chk_fail($sformatf("%m: parity write offered without a recorded sector"));

  a_pw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pw_valid && !pw_ready |=>
                   pw_valid && $stable(
      {pw_slot, pw_word, pw_data}
  ))
  else chk_fail($sformatf("%m: parity write dropped or changed before it was taken"));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) pw_push |-> ef_ready)
  else chk_fail($sformatf("%m: encoder job pushed into a full job FIFO"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {be_par_valid, pr_valid_q, pr_have_q, pw_valid, pw_push}
  ))
  else chk_fail($sformatf("%m: unknown control value"));

endmodule

bind bnf_dma_h2s_bch bnf_dma_h2s_bch_chk #(
    .AXI_DW   (AXI_DW),
    .T_MAX    (T_MAX),
    .WORD_W   (WORD_W),
    .BUF_SLOTS(BUF_SLOTS)
) u_bnf_dma_h2s_bch_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .be_par_valid(be_par_valid),
    .be_par_ready(be_par_ready),
    .be_par_t    (be_par_t),
    .pr_record   (pr_record),
    .pr_valid_q  (pr_valid_q),
    .pr_have_q   (pr_have_q),
    .pw_valid    (pw_valid),
    .pw_ready    (pw_ready),
    .pw_slot     (pw_slot),
    .pw_word     (pw_word),
    .pw_data     (pw_data),
    .pw_push     (pw_push),
    .ef_ready    (ef_ready)
);
