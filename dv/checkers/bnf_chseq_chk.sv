// bnf_chseq_chk: bound checker of bnf_chseq.
//
// Checks the handshakes of the sequencer's scheduler and PHY adapter ports (sources hold valid
// and payload until ready: sd_op as received, cs_done, cs_uop as driven), that returns never
// collide, that operations are loaded only into idle engines, that the per-engine one-hot
// selects (bus grant, done, allocation, free, load) are one-hot or zero, that a resume goes only
// to a suspended engine, and that the two engines of a die never both run operations outside a
// suspend. Suspend decisions ("Suspend and resume"): an engine requests its suspend segment
// only with its die's read-waiting flag (sd_rd_wait, registered at the input: the value of two
// cycles before the first request cycle) set, or when it has sent the suspend command for the
// same suspend op before (an erase retried after a time-out), and withdraws a suspend only with
// the flag clear; either decision only with no data segment of the channel outstanding (in the
// grant register, or granted and its closing SYNC not back); a suspend segment is granted only
// with no data segment outstanding (the suspend command never waits behind a codeword
// transfer); and at a withdrawal the die's active-engine bit already points at the withdrawing
// engine. The allocation, free, routing, bus and done parts have their own checkers
// (bnf_chseq_slot_chk, bnf_chseq_ret_chk, bnf_chseq_bus_chk, bnf_chseq_done_chk).
module bnf_chseq_chk #(
    parameter int DIES_PER_CH = 4,
    parameter int NUM_TAGS    = 64,
    parameter int BUF_SLOTS   = 128,
    parameter int NENG        = 8,
    parameter int CE_W        = 2,
    parameter int EW          = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    // scheduler side
    input logic                         sd_op_valid,
    input logic                         sd_op_ready,
    input logic [                  3:0] sd_op_kind,
    input logic [             CE_W-1:0] sd_op_ce,
    input logic [ $clog2(NUM_TAGS)-1:0] sd_op_tag,
    input logic [                 19:0] sd_op_row,
    input logic [      DIES_PER_CH-1:0] sd_rd_wait,
    input logic                         cs_done_valid,
    input logic                         cs_done_ready,
    input logic [             CE_W-1:0] cs_done_ce,
    input logic [                  3:0] cs_done_kind,
    input logic [ $clog2(NUM_TAGS)-1:0] cs_done_tag,
    input logic [ $clog2(NUM_TAGS)-1:0] cs_done_tag2,
    input logic                         cs_done_mp,
    input logic [                  7:0] cs_done_status,
    input logic [                 31:0] cs_done_data,
    input logic                         cs_done_offline,
    input logic                         cs_done_susp_done,
    // micro-ops
    input logic                         cs_uop_valid,
    input logic                         cs_uop_ready,
    input logic [                  2:0] cs_uop_type,
    input logic [             CE_W-1:0] cs_uop_ce,
    input logic [                 15:0] cs_uop_arg,
    input logic                         cs_uop_sink,
    input logic [$clog2(BUF_SLOTS)-1:0] cs_uop_slot,
    input logic [ $clog2(NUM_TAGS)-1:0] cs_uop_tag,
    input logic [                  2:0] cs_uop_cw,
    input logic [                 19:0] cs_uop_row,
    input logic [                  1:0] cs_uop_code,
    input logic [$clog2(BUF_SLOTS)-1:0] cs_uop_rctx,
    input logic                         cs_uop_rctx_vld,
    // slot release, allocation
    input logic                         cs_free_valid,
    input logic                         cs_alloc_valid,
    input logic                         cs_rc_alloc_valid,
    // PHY adapter returns and their routing
    input logic                         ph_st_valid,
    input logic                         ph_sync_valid,
    // engines
    input logic [             NENG-1:0] e_op_ld,
    input logic [             NENG-1:0] e_busy,
    input logic [             NENG-1:0] e_suspended,
    input logic [             NENG-1:0] e_resolving,
    input logic [             NENG-1:0] e_dn_req,
    input logic [             NENG-1:0] e_gnt,
    input logic [             NENG-1:0] e_dn_ack,
    input logic [             NENG-1:0] e_al_acc,
    input logic [             NENG-1:0] e_fr_ack,
    input logic [             NENG-1:0] e_susp_ld,
    input logic [             NENG-1:0] e_resume_go,
    input logic [             NENG-1:0] e_req,
    input logic [           4*NENG-1:0] e_seg,
    input logic [             NENG-1:0] e_req_data,
    input logic [           4*NENG-1:0] e_dn_kind,
    input logic [           8*NENG-1:0] e_dn_status,
    input logic [      DIES_PER_CH-1:0] die_act,
    // bus arbiter: registered grant, closing SYNC of a data segment returned
    input logic                         ba_gnt_vld,
    input logic [               EW-1:0] ba_gnt_idx,
    input logic                         data_sync_ret
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  // ---------------------------------------------------------------- port handshakes
  a_sd_op_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      sd_op_valid && !sd_op_ready |=> sd_op_valid && $stable(
      {sd_op_kind, sd_op_ce, sd_op_tag, sd_op_row}
  ))
  else chk_fail($sformatf("%m: sd_op changed before sd_op_ready"));

  a_done_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      cs_done_valid && !cs_done_ready |=> cs_done_valid && $stable(
      {cs_done_ce, cs_done_kind, cs_done_tag, cs_done_tag2, cs_done_mp, cs_done_status,
       cs_done_data, cs_done_offline, cs_done_susp_done}
  ))
  else chk_fail($sformatf("%m: cs_done changed before cs_done_ready"));

  a_uop_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      cs_uop_valid && !cs_uop_ready |=> cs_uop_valid && $stable(
      {cs_uop_type, cs_uop_ce, cs_uop_arg, cs_uop_sink, cs_uop_slot, cs_uop_tag, cs_uop_cw,
       cs_uop_row, cs_uop_code, cs_uop_rctx, cs_uop_rctx_vld}
  ))
  else chk_fail($sformatf("%m: cs_uop changed before cs_uop_ready"));

  // ---------------------------------------------------------------- return routing
  a_returns_apart :
  assert property (@(posedge clk) disable iff (chk_off) !(ph_sync_valid && ph_st_valid))
  else chk_fail($sformatf("%m: SYNC and status byte in one cycle"));

  // ---------------------------------------------------------------- engines and selects
  a_load_idle :
  assert property (@(posedge clk) disable iff (chk_off) (e_op_ld & e_busy) == '0)
  else chk_fail($sformatf("%m: operation loaded into a busy engine (%b)", e_op_ld & e_busy));

  a_onehot_load :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(e_op_ld | e_susp_ld))
  else chk_fail($sformatf("%m: more than one engine loaded"));

  a_onehot_gnt :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(e_gnt))
  else chk_fail($sformatf("%m: bus grant not one-hot (%b)", e_gnt));

  a_onehot_dn_ack :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(e_dn_ack))
  else chk_fail($sformatf("%m: done acknowledge not one-hot (%b)", e_dn_ack));

  a_onehot_al_acc :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(e_al_acc))
  else chk_fail($sformatf("%m: allocation acknowledge not one-hot"));

  a_onehot_fr_ack :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(e_fr_ack))
  else chk_fail($sformatf("%m: free acknowledge not one-hot"));

  a_resume_suspended :
  assert property (@(posedge clk) disable iff (chk_off) (e_resume_go & ~e_suspended) == '0)
  else chk_fail($sformatf("%m: resume of an engine that is not suspended"));

  genvar gd;
  generate
    for (gd = 0; gd < DIES_PER_CH; gd++) begin : g_die
      logic run0;
      logic run1;
      assign run0 = e_busy[2*gd] && !e_suspended[2*gd] && !e_resolving[2*gd] && !e_dn_req[2*gd];
      assign run1 = e_busy[2*gd+1] && !e_suspended[2*gd+1] && !e_resolving[2*gd+1] &&
                    !e_dn_req[2*gd+1];
      a_one_running :
      assert property (@(posedge clk) disable iff (chk_off) !(run0 && run1))
      else chk_fail($sformatf("%m: both engines of die %0d run an operation", gd));
    end
  endgenerate

  // ---------------------------------------------------------------- suspend decisions
  localparam logic [3:0] SEG_SUSPEND = 4'd11;
  localparam logic [3:0] OPK_SUSPEND = 4'd8;
  localparam logic [7:0] ST_ABORTED = 8'h0A;

  // The read-waiting flags as the sequencer registers them (rdw1_q) and one cycle later
  // (rdw2_q: at the first cycle of a decision's effect, the value the decision saw). A data
  // segment is outstanding from its registered grant until its closing SYNC (dbusy_q after the
  // grant cycle); dout_q keeps that at the last edge.
  logic [DIES_PER_CH-1:0] rdw1_q;
  logic [DIES_PER_CH-1:0] rdw2_q;
  logic                   dbusy_q;
  logic                   dout;
  logic                   dout_q;
  logic [       NENG-1:0] sreq;
  logic [       NENG-1:0] sreq_q;
  logic [       NENG-1:0] wdn;
  logic [       NENG-1:0] wdn_q;
  logic [       NENG-1:0] sgnt;
  logic [       NENG-1:0] sent_q;  // a suspend segment was granted since the suspend load

  assign dout = dbusy_q || (ba_gnt_vld && e_req_data[ba_gnt_idx]);
  for (genvar ge = 0; ge < NENG; ge++) begin : g_sreq
    assign sreq[ge] = e_req[ge] && (e_seg[4*ge+:4] == SEG_SUSPEND);
    assign sgnt[ge] = e_gnt[ge] && (e_seg[4*ge+:4] == SEG_SUSPEND);
    assign wdn[ge]  = e_dn_req[ge] && (e_dn_kind[4*ge+:4] == OPK_SUSPEND) &&
                      (e_dn_status[8*ge+:8] == ST_ABORTED);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdw1_q  <= '0;
      rdw2_q  <= '0;
      dbusy_q <= 1'b0;
      dout_q  <= 1'b0;
      sreq_q  <= '0;
      wdn_q   <= '0;
      sent_q  <= '0;
    end else begin
      rdw1_q <= sd_rd_wait;
      rdw2_q <= rdw1_q;
      if (ba_gnt_vld && e_req_data[ba_gnt_idx]) dbusy_q <= 1'b1;
      else if (data_sync_ret) dbusy_q <= 1'b0;
      dout_q <= dout;
      sreq_q <= sreq;
      wdn_q  <= wdn;
      sent_q <= (sent_q | sgnt) & ~e_susp_ld;
    end
  end

  for (genvar ge = 0; ge < NENG; ge++) begin : g_susp
    a_susp_rd_wait :
    assert property (@(posedge clk) disable iff (chk_off)
        !(sreq[ge] && !sreq_q[ge]) || ((rdw2_q[ge/2] || sent_q[ge]) && !dout_q))
    else
      chk_fail($sformatf(
               "%m: engine %0d requests a suspend segment (read waiting %0b, data outstanding %0b)",
               ge,
               rdw2_q[ge/2],
               dout_q
               ));

    a_wd_rd_wait :
    assert property (@(posedge clk) disable iff (chk_off)
        !(wdn[ge] && !wdn_q[ge]) || (!rdw2_q[ge/2] && !dout_q))
    else
      chk_fail($sformatf(
               "%m: engine %0d withdraws a suspend (read waiting %0b, data outstanding %0b)",
               ge,
               rdw2_q[ge/2],
               dout_q
               ));

    a_susp_gnt_data :
    assert property (@(posedge clk) disable iff (chk_off) !sgnt[ge] || !dbusy_q)
    else chk_fail($sformatf("%m: engine %0d suspend segment granted behind a data segment", ge));

    a_wd_active :
    assert property (@(posedge clk) disable iff (chk_off)
        !(wdn[ge] && !wdn_q[ge]) || (die_act[ge/2] == ((ge % 2) == 1)))
    else chk_fail($sformatf("%m: engine %0d withdraws a suspend but is not the active one", ge));
  end

  logic ctl_known;
  assign ctl_known = !$isunknown(
      {sd_op_ready, cs_done_valid, cs_uop_valid, cs_alloc_valid, cs_rc_alloc_valid, cs_free_valid}
  );

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) ctl_known)
  else chk_fail($sformatf("%m: unknown value on a valid or ready output"));

endmodule

bind bnf_chseq bnf_chseq_chk #(
    .DIES_PER_CH(DIES_PER_CH),
    .NUM_TAGS   (NUM_TAGS),
    .BUF_SLOTS  (BUF_SLOTS),
    .NENG       (NENG),
    .CE_W       (CE_W),
    .EW         (EW)
) u_bnf_chseq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sd_op_valid      (sd_op_valid),
    .sd_op_ready      (sd_op_ready),
    .sd_op_kind       (sd_op_kind),
    .sd_op_ce         (sd_op_ce),
    .sd_op_tag        (sd_op_tag),
    .sd_op_row        (sd_op_row),
    .sd_rd_wait       (sd_rd_wait),
    .cs_done_valid    (cs_done_valid),
    .cs_done_ready    (cs_done_ready),
    .cs_done_ce       (cs_done_ce),
    .cs_done_kind     (cs_done_kind),
    .cs_done_tag      (cs_done_tag),
    .cs_done_tag2     (cs_done_tag2),
    .cs_done_mp       (cs_done_mp),
    .cs_done_status   (cs_done_status),
    .cs_done_data     (cs_done_data),
    .cs_done_offline  (cs_done_offline),
    .cs_done_susp_done(cs_done_susp_done),
    .cs_uop_valid     (cs_uop_valid),
    .cs_uop_ready     (cs_uop_ready),
    .cs_uop_type      (cs_uop_type),
    .cs_uop_ce        (cs_uop_ce),
    .cs_uop_arg       (cs_uop_arg),
    .cs_uop_sink      (cs_uop_sink),
    .cs_uop_slot      (cs_uop_slot),
    .cs_uop_tag       (cs_uop_tag),
    .cs_uop_cw        (cs_uop_cw),
    .cs_uop_row       (cs_uop_row),
    .cs_uop_code      (cs_uop_code),
    .cs_uop_rctx      (cs_uop_rctx),
    .cs_uop_rctx_vld  (cs_uop_rctx_vld),
    .cs_free_valid    (cs_free_valid),
    .cs_alloc_valid   (cs_alloc_valid),
    .cs_rc_alloc_valid(cs_rc_alloc_valid),
    .ph_st_valid      (ph_st_valid),
    .ph_sync_valid    (ph_sync_valid),
    .e_op_ld          (e_op_ld),
    .e_busy           (e_busy),
    .e_suspended      (e_suspended),
    .e_resolving      (e_resolving),
    .e_dn_req         (e_dn_req),
    .e_gnt            (e_gnt),
    .e_dn_ack         (e_dn_ack),
    .e_al_acc         (e_al_acc),
    .e_fr_ack         (e_fr_ack),
    .e_susp_ld        (e_susp_ld),
    .e_resume_go      (e_resume_go),
    .e_req            (e_req),
    .e_seg            (e_seg),
    .e_req_data       (e_req_data),
    .e_dn_kind        (e_dn_kind),
    .e_dn_status      (e_dn_status),
    .die_act          (die_act),
    .ba_gnt_vld       (ba_gnt_vld),
    .ba_gnt_idx       (ba_gnt_idx),
    .data_sync_ret    (data_sync_ret)
);
