// bnf_bch_join_chk: bound checker of bnf_bch_join.
//
// Checks that every accepted job finds a free entry, that a decoder result names the context of
// an open entry and no two open entries share a context or a slot, the handshakes of the result
// and the correction job (valid held with a stable payload until ready), that a correction job
// is offered only after its result was taken, and known control outputs after reset.
module bnf_bch_join_chk #(
    parameter int T_MAX  = 8,
    parameter int SLOT_W = 7,
    parameter int CTX_W  = 7,
    parameter int PAY_W  = 22,
    parameter int NENT   = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                jb_fire,
    input logic                dr_valid,
    input logic                dr_ready,
    input logic [   CTX_W-1:0] dr_ctx,
    input logic                jr_valid,
    input logic                jr_ready,
    input logic [   CTX_W-1:0] jr_ctx,
    input logic                jr_ok,
    input logic                jr_bch,
    input logic [   PAY_W-1:0] jr_pay,
    input logic                bj_valid,
    input logic                bj_ready,
    input logic [15*T_MAX-1:0] bj_syn,
    input logic [  SLOT_W-1:0] bj_slot,
    input logic [   CTX_W-1:0] bj_ctx,
    input logic [    NENT-1:0] bj_ent_v_q,
    input logic                bj_alloc_ok,
    input logic [   CTX_W-1:0] bj_ent_ctx_q [NENT],
    input logic [  SLOT_W-1:0] bj_ent_slot_q[NENT],
    input logic                j1_sent_q
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  function automatic bit f_dr_hit();
    for (int e = 0; e < NENT; e++) if (bj_ent_v_q[e] && bj_ent_ctx_q[e] == dr_ctx) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit f_dup();
    for (int e = 0; e < NENT; e++)
    for (int f = e + 1; f < NENT; f++)
    if (bj_ent_v_q[e] && bj_ent_v_q[f] &&
        (bj_ent_ctx_q[e] == bj_ent_ctx_q[f] || bj_ent_slot_q[e] == bj_ent_slot_q[f]))
      return 1'b1;
    return 1'b0;
  endfunction

  a_alloc :
  assert property (@(posedge clk) disable iff (chk_off) jb_fire |-> bj_alloc_ok)
  else chk_fail($sformatf("%m: a job accepted with every entry open"));

  a_result_entry :
  assert property (@(posedge clk) disable iff (chk_off) dr_valid && dr_ready |-> f_dr_hit())
  else chk_fail($sformatf("%m: decoder result for context %0d without an entry", dr_ctx));

  a_unique :
  assert property (@(posedge clk) disable iff (chk_off) !f_dup())
  else chk_fail($sformatf("%m: two open entries share a context or a slot"));

  a_jr_stable :
  assert property (@(posedge clk) disable iff (chk_off)
    jr_valid && !jr_ready |=> jr_valid && $stable(
      {jr_ctx, jr_ok, jr_bch, jr_pay}
  ))
  else chk_fail($sformatf("%m: result changed or dropped before its transfer"));

  a_bj_stable :
  assert property (@(posedge clk) disable iff (chk_off)
    bj_valid && !bj_ready |=> bj_valid && $stable(
      {bj_syn, bj_slot, bj_ctx}
  ))
  else chk_fail($sformatf("%m: correction job changed or dropped before its transfer"));

  a_bj_after_jr :
  assert property (@(posedge clk) disable iff (chk_off) bj_valid |-> j1_sent_q && !jr_valid)
  else chk_fail($sformatf("%m: correction job offered before its result was taken"));

  a_known :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown({dr_ready, jr_valid, bj_valid}))
  else chk_fail($sformatf("%m: unknown control output"));

endmodule

bind bnf_bch_join bnf_bch_join_chk #(
    .T_MAX (T_MAX),
    .SLOT_W(SLOT_W),
    .CTX_W (CTX_W),
    .PAY_W (PAY_W),
    .NENT  (NENT)
) u_bnf_bch_join_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .jb_fire      (jb_fire),
    .dr_valid     (dr_valid),
    .dr_ready     (dr_ready),
    .dr_ctx       (dr_ctx),
    .jr_valid     (jr_valid),
    .jr_ready     (jr_ready),
    .jr_ctx       (jr_ctx),
    .jr_ok        (jr_ok),
    .jr_bch       (jr_bch),
    .jr_pay       (jr_pay),
    .bj_valid     (bj_valid),
    .bj_ready     (bj_ready),
    .bj_syn       (bj_syn),
    .bj_slot      (bj_slot),
    .bj_ctx       (bj_ctx),
    .bj_ent_v_q   (bj_ent_v_q),
    .bj_alloc_ok  (bj_alloc_ok),
    .bj_ent_ctx_q (bj_ent_ctx_q),
    .bj_ent_slot_q(bj_ent_slot_q),
    .j1_sent_q    (j1_sent_q)
);
