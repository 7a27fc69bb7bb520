// bnf_chseq_die_chk: bound checker of bnf_chseq_die (dispatch and die state).
//
// Checks that the operation register is consumed only while valid and by exactly one of the
// dispatch outcomes (engine load, suspend load, pending resume, immediate done), that the
// immediate done is held with stable fields until acknowledged, that a pending resume is
// started only for a die whose other engine holds a suspended operation, and that cs_ctx_busy
// of the operation's die is high in the second cycle after the operation was accepted (the
// cycle after it enters the operation register), for every operation but a suspend (Channel
// sequencer page, "Engines and die state"). Active-engine bit ("Engines and die state",
// "Suspend and resume"): it changes only at a suspend load of the die, a resume start, or back
// to the die's engine that is resolving its suspend (a withdrawn suspend), and when an engine's
// suspend is resolved with the engine still holding its program or erase (withdrawn: the
// operation goes on in its busy wait), the bit points at that engine.
module bnf_chseq_die_chk #(
    parameter int DIES_PER_CH = 4,
    parameter int NUM_TAGS    = 64,
    parameter int CE_W        = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        op_vld,
    input logic                        op_pop,
    input logic                        ds_load,
    input logic                        ds_susp,
    input logic                        ds_res_pend,
    input logic                        ds_imm,
    input logic                        im_vld,
    input logic                        im_ack,
    input logic [                 3:0] im_kind,
    input logic [$clog2(NUM_TAGS)-1:0] im_tag,
    input logic [            CE_W-1:0] im_ce,
    input logic [     DIES_PER_CH-1:0] rs_go,
    input logic [     DIES_PER_CH-1:0] rd_oth_susp,
    input logic [     DIES_PER_CH-1:0] die_res_pend_q,
    input logic [     DIES_PER_CH-1:0] die_act_q,
    input logic [   2*DIES_PER_CH-1:0] e_resolving,
    input logic [   2*DIES_PER_CH-1:0] e_holds_pe,
    input logic [                 3:0] op_kind,
    input logic [            CE_W-1:0] op_ce,
    input logic [     DIES_PER_CH-1:0] cs_ctx_busy
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_pop_valid :
  assert property (@(posedge clk) disable iff (chk_off) op_pop |-> op_vld)
  else chk_fail($sformatf("%m: operation register consumed while empty"));

  a_one_outcome :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      {ds_load, ds_susp, ds_res_pend, ds_imm}
  ))
  else chk_fail($sformatf("%m: more than one dispatch outcome for one operation"));

  a_imm_hold :
  assert property (@(posedge clk) disable iff (chk_off) im_vld && !im_ack |=> im_vld && $stable(
      {im_kind, im_tag, im_ce}
  ))
  else chk_fail($sformatf("%m: immediate done changed before its acknowledge"));

  // The operation register is written only while empty (sd_op_ready is its empty flag), so
  // op_vld rises in the cycle after each acceptance.
  localparam logic [3:0] K_SUSPEND = 4'd8;
  for (genvar gd = 0; gd < DIES_PER_CH; gd++) begin : g_busy
    a_ctx_busy_cycle :
    assert property (@(posedge clk) disable iff (chk_off) $rose(
        op_vld
    ) && (op_kind != K_SUSPEND) && (int'(op_ce) == gd) |=> cs_ctx_busy[gd])
    else
      chk_fail($sformatf(
               "%m: cs_ctx_busy[%0d] low in the second cycle after kind %0d", gd, $past(op_kind)));
  end

  a_resume_start :
  assert property (@(posedge clk) disable iff (chk_off)
      (rs_go & ~(die_res_pend_q & rd_oth_susp)) == '0)
  else chk_fail($sformatf("%m: resume started without a pending resume of a suspended engine"));

  // Active-engine bit. Sampled values are kept in registers at each core clock edge: the bit,
  // whether a change was allowed in that cycle, the engines resolving a suspend.
  logic [  DIES_PER_CH-1:0] act_prev_q;
  logic [  DIES_PER_CH-1:0] act_ok_q;
  logic [2*DIES_PER_CH-1:0] res_prev_q;
  logic [  DIES_PER_CH-1:0] act_ok;
  for (genvar gd = 0; gd < DIES_PER_CH; gd++) begin : g_act_ok
    // a suspend load for the die, a resume start, or the die's inactive engine resolving its
    // suspend (the bit may come back to it)
    assign act_ok[gd] = (ds_susp && (int'(op_ce) == gd)) || rs_go[gd] ||
                        e_resolving[2*gd+(die_act_q[gd] ? 0 : 1)];
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_prev_q <= '0;
      act_ok_q   <= '0;
      res_prev_q <= '0;
    end else begin
      act_prev_q <= die_act_q;
      act_ok_q   <= act_ok;
      res_prev_q <= e_resolving;
    end
  end

  for (genvar gd = 0; gd < DIES_PER_CH; gd++) begin : g_act
    a_act_change :
    assert property (@(posedge clk) disable iff (chk_off)
        (die_act_q[gd] == act_prev_q[gd]) || act_ok_q[gd])
    else chk_fail($sformatf("%m: active engine of die %0d changed without a cause", gd));
    for (genvar gb = 0; gb < 2; gb++) begin : g_eng
      a_wd_act :
      assert property (@(posedge clk) disable iff (chk_off)
          !(res_prev_q[2*gd+gb] && !e_resolving[2*gd+gb] && e_holds_pe[2*gd+gb]) ||
          (die_act_q[gd] == (gb == 1)))
      else
        chk_fail($sformatf(
                 "%m: engine %0d of die %0d withdrew its suspend but is not active", gb, gd));
    end
  end

endmodule

bind bnf_chseq_die bnf_chseq_die_chk #(
    .DIES_PER_CH(DIES_PER_CH),
    .NUM_TAGS   (NUM_TAGS),
    .CE_W       (CE_W)
) u_bnf_chseq_die_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .op_vld        (op_vld),
    .op_pop        (op_pop),
    .ds_load       (ds_load),
    .ds_susp       (ds_susp),
    .ds_res_pend   (ds_res_pend),
    .ds_imm        (ds_imm),
    .im_vld        (im_vld),
    .im_ack        (im_ack),
    .im_kind       (im_kind),
    .im_tag        (im_tag),
    .im_ce         (im_ce),
    .rs_go         (rs_go),
    .rd_oth_susp   (rd_oth_susp),
    .die_res_pend_q(die_res_pend_q),
    .die_act_q     (die_act_q),
    .e_resolving   (e_resolving),
    .e_holds_pe    (e_holds_pe),
    .op_kind       (op_kind),
    .op_ce         (op_ce),
    .cs_ctx_busy   (cs_ctx_busy)
);
