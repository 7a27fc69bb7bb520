// bnf_ldpc_ms_ctx_chk: bound checker of bnf_ldpc_ms_ctx (context states and selects).
//
// Checks that each context state is a defined one, that at most one context loads and at most
// one writes back, that a job is accepted only into an idle context while none loads, that the
// write-back engine is started only while idle, that the result register takes one context at a
// time, that termination decisions come only from a decoding context, and that a finished
// context reports an iteration count between 1 and the limit latched for its job, except a job
// on a rejected code, which never decodes and reports ok = 0 with 0 iterations, and a job ended
// by abort, which reports ok = 0 (0 iterations when aborted while loading).
module bnf_ldpc_ms_ctx_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] st0,
    input logic [2:0] st1,
    input logic       job_fire,
    input logic       job_sel,
    input logic       out_go,
    input logic       out_busy,
    input logic       res_load,
    input logic       res_v,
    input logic [5:0] res_iter,
    input logic       res_ok,
    input logic       bad0,
    input logic       bad1,
    input logic       rab0,
    input logic       rab1,
    input logic       res_ab,
    input logic [5:0] iter0,
    input logic [5:0] iter1,
    input logic [5:0] max_iter0,
    input logic [5:0] max_iter1,
    input logic       decide0,
    input logic       decide1
);

  import bnf_chk_pkg::chk_fail;

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_LOAD = 3'd1;
  localparam logic [2:0] ST_DEC = 3'd2;
  localparam logic [2:0] ST_OUT = 3'd5;
  localparam logic [2:0] ST_RES = 3'd6;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_state_valid :
  assert property (@(posedge clk) disable iff (chk_off) st0 <= ST_RES && st1 <= ST_RES)
  else chk_fail($sformatf("%m: undefined context state %0d / %0d", st0, st1));

  a_one_load :
  assert property (@(posedge clk) disable iff (chk_off) !(st0 == ST_LOAD && st1 == ST_LOAD))
  else chk_fail($sformatf("%m: both contexts loading"));

  a_one_out :
  assert property (@(posedge clk) disable iff (chk_off) !(st0 == ST_OUT && st1 == ST_OUT))
  else chk_fail($sformatf("%m: both contexts writing back"));

  a_job_idle :
  assert property (@(posedge clk) disable iff (chk_off)
      job_fire |-> (job_sel ? st1 : st0) == ST_IDLE && st0 != ST_LOAD && st1 != ST_LOAD)
  else chk_fail($sformatf("%m: job accepted into a busy context"));

  a_out_idle :
  assert property (@(posedge clk) disable iff (chk_off) out_go |-> !out_busy)
  else chk_fail($sformatf("%m: write-back started while busy"));

  a_res_from_res :
  assert property (@(posedge clk) disable iff (chk_off) res_load |-> st0 == ST_RES || st1 == ST_RES)
  else chk_fail($sformatf("%m: result loaded without a finished context"));

  a_decide_dec :
  assert property (@(posedge clk) disable iff (chk_off)
      (decide0 |-> st0 == ST_DEC) and (decide1 |-> st1 == ST_DEC))
  else chk_fail($sformatf("%m: decision outside decoding"));

  a_res_iter :
  assert property (@(posedge clk) disable iff (chk_off) res_v |->
      res_iter >= 6'd1 || (!res_ok && res_iter == 6'd0))
  else chk_fail($sformatf("%m: result iteration count %0d", res_iter));

  a_iter0 :
  assert property (@(posedge clk) disable iff (chk_off)
      st0 == ST_RES && !bad0 && !rab0 |-> iter0 >= 6'd1 && iter0 <= max_iter0 && max_iter0 >= 6'd1)
  else chk_fail($sformatf("%m: context 0 iteration count %0d, limit %0d", iter0, max_iter0));

  a_iter1 :
  assert property (@(posedge clk) disable iff (chk_off)
      st1 == ST_RES && !bad1 && !rab1 |-> iter1 >= 6'd1 && iter1 <= max_iter1 && max_iter1 >= 6'd1)
  else chk_fail($sformatf("%m: context 1 iteration count %0d, limit %0d", iter1, max_iter1));

  a_bad_no_dec :
  assert property (@(posedge clk) disable iff (chk_off)
      !(bad0 && st0 == ST_DEC) && !(bad1 && st1 == ST_DEC)
      && (!(bad0 && st0 == ST_RES) || iter0 == 6'd0) && (!(bad1 && st1 == ST_RES) || iter1 == 6'd0))
  else chk_fail($sformatf("%m: a job on a rejected code decoded or reported iterations"));

  a_abort_res :
  assert property (@(posedge clk) disable iff (chk_off) res_v && res_ab |-> !res_ok)
  else chk_fail($sformatf("%m: result with abort and ok"));

  c_both_res :
  cover property (@(posedge clk) disable iff (chk_off) st0 == ST_RES && st1 == ST_RES);

endmodule

bind bnf_ldpc_ms_ctx bnf_ldpc_ms_ctx_chk u_bnf_ldpc_ms_ctx_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .st0      (cx_st_q[0]),
    .st1      (cx_st_q[1]),
    .job_fire (cx_job_fire),
    .job_sel  (cx_job_sel),
    .out_go   (out_go),
    .out_busy (out_busy),
    .res_load (cx_res_load),
    .res_v    (cx_res_v_q),
    .res_iter (cx_res_iter_q),
    .res_ok   (cx_res_ok_q),
    .bad0     (cx_bad_q[0]),
    .bad1     (cx_bad_q[1]),
    .rab0     (cx_rab_q[0]),
    .rab1     (cx_rab_q[1]),
    .res_ab   (cx_res_ab_q),
    .iter0    (cx_iter_q[0]),
    .iter1    (cx_iter_q[1]),
    .max_iter0(cx_mi_q[0]),
    .max_iter1(cx_mi_q[1]),
    .decide0  (g_ctx[0].cx_decide),
    .decide1  (g_ctx[1].cx_decide)
);
