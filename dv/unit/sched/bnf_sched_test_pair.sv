// bnf_sched_test_pair: directed test of multi-plane pairing and cache-read chaining (the Die
// scheduler page, "Multi-plane pairing" and "Cache-read chaining"), with cfg_mp_en and
// cfg_cache_en on. It drives the unit's ports itself and answers the operations with a small
// sequencer of its own (one operation per die, a done a fixed time later, a multi-plane done
// with a status per plane), because the ordering model of the other tests predicts single-plane
// operations only. Each phase queues its commands with scheduling disabled, then enables it and
// compares the operations of the die, in order, with the list that the page's rules give
// (written out below), and every sd_done status with the one its plane's status gives:
//   programs: t0 (plane 0, page 5) pairs with t2 (plane 1, page 5) from window position 2
//     (t1 is on plane 0); t3 waits for t2 (same block); then t1 alone; t3 with t4 (page 6);
//     t5 alone (t6 has the no-pair flag); t6 alone. Plane two of the first pair fails.
//   reads (queued t0, t1, t4, t2, t3, t5, each to its own block): t0 and t4 (page 1 of both
//     planes, t4 at window position 2) pair; t1, t2, t3 (plane 0) chain as FIRST, NEXT, LAST
//     (t3's successor t5 has the no-cache flag); t5 alone.
//   erases: t0 and t1 (two planes, any page) pair.
// Then the pairing hold (P7), programs t0 (plane 0) and t1 (plane 1) of one page on die 2, each
// of two codewords, queued unstaged; scheduling is enabled and t0 is staged first:
//   hold: cfg_pair_hold 1,000: nothing is issued for 60 cycles while t1 is unstaged; once t1 is
//     staged, t0 and t1 leave as one pair within 20 cycles.
//   bound: cfg_pair_hold 100: t0 leaves alone no earlier than 100 cycles and no later than 120
//     cycles after its last staging report; t1, staged later, goes alone.
//   abort: cfg_pair_hold 5,000: t1 is aborted (and its staging ends with an error report, as
//     the DMA's does): t0 leaves alone within 20 cycles of the abort, t1 ends ABORTED.
//   off: cfg_pair_hold 0: t0 leaves alone within 20 cycles of its last staging report; t1,
//     staged later, goes alone.
// The bound checkers (bnf_sched_pair_chk among them) run throughout. As the recovery controller
// would, the test reports every codeword of a read whose done had status OK on rc_cw_*, one per
// cycle, after its sd_done.
class bnf_sched_test_pair;
  localparam int DIE_W = $clog2(NDIE);
  sched_vif_t vif;
  string name;
  string fail_reason;
  longint cycle;

  // expected and seen operations of the phase: {kind, tag, mp, tag2, cache}
  int exp_ops[$];
  int got_ops[$];
  longint got_cyc[$];  // the cycle of each seen operation
  int exp_st[NUM_TAGS];  // expected sd_done status per tag, -1 none
  int got_st[NUM_TAGS];
  // the test's sequencer: per channel one operation at a time
  bit op_act[NUM_CH];
  int op_ce[NUM_CH];
  int op_kind[NUM_CH];
  int op_tag[NUM_CH];
  int op_tag2[NUM_CH];
  bit op_mp[NUM_CH];
  int op_timer[NUM_CH];
  int op_tail[NUM_CH];
  bit presenting[NUM_CH];
  int plane2_st;  // status code of plane two in this phase's multi-plane dones
  int op_time;  // cycles from an operation's acceptance to its done
  int n_pairs;
  int n_chained;
  // the recovery controller's side: kind and codeword count per tag, reports still to send
  int cmd_kind[NUM_TAGS];
  int cmd_cwc[NUM_TAGS];
  int cw_q[$];

  function new(string name, sched_vif_t vif);
    this.name = name;
    this.vif = vif;
    fail_reason = "";
    cycle = 0;
    n_pairs = 0;
    n_chained = 0;
    op_time = 20;
  endfunction

  static function int op_code(int kind, int tag, bit mp, int tag2, int cache);
    return (kind << 24) | (tag << 16) | (int'(mp) << 15) | ((mp ? tag2 : 0) << 4) | cache;
  endfunction

  static function string op_str(int v);
    return $sformatf(
        "kind %0d tag %0d mp %0d tag2 %0d cache %0d",
        (v >> 24) & 15,
        (v >> 16) & 255,
        (v >> 15) & 1,
        (v >> 4) & 255,
        v & 3
    );
  endfunction

  function void idle_inputs();
    vif.cfg_enable = 1'b0;
    vif.cfg_mp_en = 1'b1;
    vif.cfg_pair_hold = 16'd1000;
    vif.cfg_cache_en = 1'b1;
    vif.cfg_susp_en = 1'b0;
    vif.cfg_age_limit = 16'hFFFF;
    vif.cfg_susp_reads = 8'd4;
    vif.cfg_susp_time = 16'd1000;
    vif.qm_cmd_valid = 1'b0;
    vif.qm_cmd_tag = '0;
    vif.qm_cmd_ring = '0;
    vif.qm_cmd_kind = '0;
    vif.qm_cmd_die = '0;
    vif.qm_cmd_row = '0;
    vif.qm_cmd_cw_start = '0;
    vif.qm_cmd_cw_cnt = '0;
    vif.qm_cmd_code = '0;
    vif.qm_cmd_faddr = '0;
    vif.qm_cmd_fdata = '0;
    vif.qm_cmd_nopair = 1'b0;
    vif.qm_cmd_nocache = 1'b0;
    vif.sd_done_ready = 1'b1;
    vif.dh_stg_valid = 1'b0;
    vif.dh_stg_tag = '0;
    vif.dh_stg_cw = '0;
    vif.dh_stg_slot = '0;
    vif.dh_stg_err = 1'b0;
    vif.sd_free_ready = 1'b1;
    vif.rc_rd_valid = 1'b0;
    vif.rc_rd_tag = '0;
    vif.rc_rd_ctx = '0;
    vif.rc_rd_die = '0;
    vif.rc_rd_row = '0;
    vif.rc_rd_cw = '0;
    vif.rc_rd_code = '0;
    vif.rc_rd_oset = '0;
    vif.rc_rd_soft = 1'b0;
    vif.sd_rd_drop_ready = 1'b1;
    vif.rc_cw_valid = 1'b0;
    vif.rc_cw_ready = 1'b1;
    vif.rc_cw_tag = '0;
    vif.qm_abort_valid = 1'b0;
    vif.qm_abort_tag = '0;
    vif.sd_op_ready = '0;
    vif.cs_ctx_busy = '0;
    vif.cs_done_valid = '0;
    vif.cs_done_ce = '0;
    vif.cs_done_kind = '0;
    vif.cs_done_tag = '0;
    vif.cs_done_tag2 = '0;
    vif.cs_done_mp = '0;
    vif.cs_done_status = '0;
    vif.cs_done_data = '0;
    vif.cs_done_offline = '0;
    vif.cs_done_susp_done = '0;
  endfunction

  // One cycle of the test's sequencer and queue manager: inputs after the rising edge
  // (step_drive), the handshakes sampled at the falling edge (step_sample). A test that needs
  // more inputs or checks in every cycle overrides it around the two.
  virtual task step();
    step_drive();
    step_sample();
  endtask

  task step_drive();
    @(posedge vif.clk);
    #1;
    cycle++;
    for (int c = 0; c < NUM_CH; c++) begin
      if (op_act[c] && !presenting[c]) begin
        if (op_timer[c] > 0) op_timer[c]--;
        if (op_timer[c] == 0) begin
          int s1;
          int s2;
          presenting[c] = 1'b1;
          s1 = ST_OK;
          s2 = plane2_st;
          vif.cs_done_ce[c*CE_W+:CE_W] = CE_W'(op_ce[c]);
          vif.cs_done_kind[c*4+:4] = 4'(op_kind[c]);
          vif.cs_done_tag[c*TAG_W+:TAG_W] = TAG_W'(op_tag[c]);
          vif.cs_done_tag2[c*TAG_W+:TAG_W] = TAG_W'(op_tag2[c]);
          vif.cs_done_mp[c] = op_mp[c];
          vif.cs_done_status[c*8+:8] = op_mp[c] ? 8'(s2) : 8'(s1);
          vif.cs_done_data[c*32+:32] = op_mp[c] ? {16'd0, 8'(s2), 8'(s1)} : 32'd0;
        end
      end
      vif.cs_done_valid[c] = presenting[c];
      vif.sd_op_ready[c]   = !op_act[c];
      for (int d = 0; d < DIES_PER_CH; d++) begin
        vif.cs_ctx_busy[c*DIES_PER_CH+d] = (op_act[c] && op_ce[c] == d) || op_tail[c] > 0;
      end
      if (op_tail[c] > 0) op_tail[c]--;
    end
    vif.rc_cw_valid = (cw_q.size() > 0);
    vif.rc_cw_tag   = (cw_q.size() > 0) ? TAG_W'(cw_q[0]) : '0;
  endtask

  task step_sample();
    @(negedge vif.clk);
    for (int c = 0; c < NUM_CH; c++) begin
      if (vif.sd_op_valid[c] && vif.sd_op_ready[c]) begin
        int v;
        op_act[c] = 1'b1;
        op_ce[c] = int'(vif.sd_op_ce[c*CE_W+:CE_W]);
        op_kind[c] = int'(vif.sd_op_kind[c*4+:4]);
        op_tag[c] = int'(vif.sd_op_tag[c*TAG_W+:TAG_W]);
        op_tag2[c] = int'(vif.sd_op_tag2[c*TAG_W+:TAG_W]);
        op_mp[c] = vif.sd_op_mp[c];
        op_timer[c] = op_time;
        v = op_code(op_kind[c], op_tag[c], op_mp[c], op_tag2[c], int'(vif.sd_op_cache[c*2+:2]));
        got_ops.push_back(v);
        got_cyc.push_back(cycle);
        if (op_mp[c]) n_pairs++;
        if (vif.sd_op_cache[c*2+:2] != CACHE_NONE) n_chained++;
        $display("%s: cycle %0d: channel %0d die %0d: %s", name, cycle, c, op_ce[c], op_str(v));
      end
      if (presenting[c] && vif.cs_done_ready[c]) begin
        presenting[c] = 1'b0;
        op_act[c] = 1'b0;
        op_tail[c] = 2;
      end
    end
    if (vif.rc_cw_valid && vif.rc_cw_ready) void'(cw_q.pop_front());
    if (vif.sd_done_valid && vif.sd_done_ready) begin
      if (got_st[vif.sd_done_tag] >= 0)
        fail($sformatf("second sd_done for tag %0d", vif.sd_done_tag));
      got_st[vif.sd_done_tag] = int'(vif.sd_done_status);
      if (cmd_kind[vif.sd_done_tag] == OPK_READ && vif.sd_done_status == ST_OK) begin
        for (int k = 0; k < cmd_cwc[vif.sd_done_tag]; k++) cw_q.push_back(int'(vif.sd_done_tag));
      end
    end
  endtask

  function void fail(string msg);
    if (fail_reason == "") fail_reason = $sformatf("cycle %0d: %s", cycle, msg);
  endfunction

  // Offer one command and wait for its acceptance.
  task send(int tag, int ring, int kind, int die, int blk, int page, int cwc, bit np, bit nc,
            bit stage = 1'b1);
    bit acc;
    step_drive();
    vif.qm_cmd_valid = 1'b1;
    vif.qm_cmd_tag = TAG_W'(tag);
    vif.qm_cmd_ring = 2'(ring);
    vif.qm_cmd_kind = 4'(kind);
    vif.qm_cmd_die = DIE_W'(die);
    vif.qm_cmd_row = {12'(blk), 8'(page)};
    vif.qm_cmd_cw_start = 3'd0;
    vif.qm_cmd_cw_cnt = 4'(cwc);
    vif.qm_cmd_code = 2'd0;
    vif.qm_cmd_nopair = np;
    vif.qm_cmd_nocache = nc;
    cmd_kind[tag] = kind;
    cmd_cwc[tag] = cwc;
    step_sample();
    acc = vif.qm_cmd_ready;
    while (!acc) begin
      step();
      acc = vif.qm_cmd_ready;
    end
    // the handshake happens at this rising edge
    step_drive();
    vif.qm_cmd_valid = 1'b0;
    step_sample();
    // the entry exists once the insertion's two stages have run (a report before is dropped)
    repeat (4) step();
    if (kind == OPK_PROGRAM && stage) stage_cws(tag, cwc, 1'b0);
    exp_st[tag] = ST_OK;
  endtask

  // Staging reports of a program's codewords (err: one error report instead, as the DMA gives
  // for an aborted or failed job).
  task stage_cws(int tag, int cwc, bit err);
    for (int i = 0; i < (err ? 1 : cwc); i++) begin
      step_drive();
      vif.dh_stg_valid = 1'b1;
      vif.dh_stg_tag = TAG_W'(tag);
      vif.dh_stg_cw = 3'(i);
      vif.dh_stg_slot = SLOT_W'(tag * 2 + i);
      vif.dh_stg_err = err;
      step_sample();
    end
    step_drive();
    vif.dh_stg_valid = 1'b0;
    step_sample();
  endtask

  task abort_tag(int tag);
    step_drive();
    vif.qm_abort_valid = 1'b1;
    vif.qm_abort_tag   = TAG_W'(tag);
    step_sample();
    step_drive();
    vif.qm_abort_valid = 1'b0;
    step_sample();
  endtask

  // Runs cycles until an operation has been seen or n cycles have passed.
  task wait_op(int n);
    for (int i = 0; i < n && got_ops.size() == 0; i++) step();
  endtask

  // One pairing-hold phase (see the header): t0 and t1 queued unstaged on die 2, then
  // scheduling on and t0 staged; mode 0 hold, 1 bound, 2 abort, 3 off.
  task hold_phase(string ph, int mode, int bound);
    longint c0;
    vif.cfg_pair_hold = 16'(bound);
    plane2_st = ST_OK;
    send(0, RING_HOST_WR, OPK_PROGRAM, 2, 30, 9, 2, 0, 0, 1'b0);
    send(1, RING_HOST_WR, OPK_PROGRAM, 2, 31, 9, 2, 0, 0, 1'b0);
    repeat (8) step();
    vif.cfg_enable = 1'b1;
    repeat (8) step();
    stage_cws(0, 2, 1'b0);
    // the cycle of t0's last staging report
    c0 = cycle - 1;
    case (mode)
      0: begin
        repeat (60) step();
        if (got_ops.size() != 0)
          fail($sformatf("%s: %s issued while its partner was being staged", ph, op_str(got_ops[0])
               ));
        stage_cws(1, 2, 1'b0);
        c0 = cycle - 1;
        wait_op(20);
        if (got_ops.size() == 0) fail($sformatf("%s: no pair within 20 cycles of staging", ph));
        exp_ops.push_back(op_code(OPK_PROGRAM, 0, 1, 1, CACHE_NONE));
      end
      1, 3: begin
        wait_op(((mode == 1) ? bound : 0) + 20);
        if (got_ops.size() == 0)
          fail($sformatf("%s: t0 not issued within %0d cycles", ph, bound + 20));
        else if (got_cyc[0] < c0 + ((mode == 1) ? bound : 0))
          fail($sformatf(
               "%s: t0 issued %0d cycles after it was staged, before the bound %0d",
               ph,
               got_cyc[0] - c0,
               bound
               ));
        stage_cws(1, 2, 1'b0);
        exp_ops.push_back(op_code(OPK_PROGRAM, 0, 0, 0, CACHE_NONE));
        exp_ops.push_back(op_code(OPK_PROGRAM, 1, 0, 0, CACHE_NONE));
      end
      default: begin
        repeat (30) step();
        if (got_ops.size() != 0)
          fail($sformatf("%s: %s issued while its partner was being staged", ph, op_str(got_ops[0])
               ));
        abort_tag(1);
        c0 = cycle - 1;
        stage_cws(1, 2, 1'b1);
        wait_op(20);
        if (got_ops.size() == 0 || got_cyc[0] > c0 + 20)
          fail($sformatf("%s: t0 not issued within 20 cycles of its partner's abort", ph));
        exp_ops.push_back(op_code(OPK_PROGRAM, 0, 0, 0, CACHE_NONE));
        exp_st[1] = ST_ABORTED;
      end
    endcase
    if (got_ops.size() != 0)
      $display(
          "%s: phase %s: first operation %0d cycles after the reference", name, ph, got_cyc[0] - c0
      );
    run_phase(ph);
  endtask

  // Enable scheduling, wait until every expected done has come, compare.
  task run_phase(string ph);
    int wait_cyc;
    // the windows and partners settle a few cycles after the last insertion
    repeat (8) step();
    vif.cfg_enable = 1'b1;
    wait_cyc = 0;
    forever begin
      bit all;
      step();
      wait_cyc++;
      all = 1'b1;
      for (int t = 0; t < NUM_TAGS; t++) if (exp_st[t] >= 0 && got_st[t] < 0) all = 1'b0;
      if (all || wait_cyc > 5000 || fail_reason != "") break;
    end
    repeat (20) step();
    // the codeword reports end before the tags are used again
    while (cw_q.size() > 0) step();
    vif.cfg_enable = 1'b0;
    if (wait_cyc > 5000) fail($sformatf("%s: not every command done", ph));
    if (got_ops.size() != exp_ops.size())
      fail($sformatf("%s: %0d operations, expected %0d", ph, got_ops.size(), exp_ops.size()));
    for (int i = 0; i < exp_ops.size() && i < got_ops.size(); i++) begin
      if (got_ops[i] != exp_ops[i]) begin
        fail($sformatf(
             "%s: operation %0d: %s, expected %s", ph, i, op_str(got_ops[i]), op_str(exp_ops[i])));
        break;
      end
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (exp_st[t] != got_st[t])
        fail($sformatf("%s: tag %0d done status %0d, expected %0d", ph, t, got_st[t], exp_st[t]));
    end
    if (bnf_chk_pkg::chk_errors != 0)
      fail($sformatf("%s: bound checker: %s", ph, bnf_chk_pkg::chk_first_msg));
    $display("%s: phase %s: %0d operations compared", name, ph, got_ops.size());
    exp_ops.delete();
    got_ops.delete();
    got_cyc.delete();
    for (int t = 0; t < NUM_TAGS; t++) begin
      exp_st[t] = -1;
      got_st[t] = -1;
    end
  endtask

  // Idle inputs, no operation presented, no done expected or seen, then a reset pulse: the
  // start of every run of this sequencer.
  task start_run();
    idle_inputs();
    for (int c = 0; c < NUM_CH; c++) begin
      op_act[c] = 1'b0;
      presenting[c] = 1'b0;
      op_tail[c] = 0;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      exp_st[t]   = -1;
      got_st[t]   = -1;
      cmd_kind[t] = -1;
    end
    cw_q.delete();
    vif.rst_n = 1'b0;
    repeat (5) @(posedge vif.clk);
    #1;
    vif.rst_n = 1'b1;
  endtask

  task run(output bit passed);
    int d;
    start_run();
    repeat (5) step();
    // programs to die 0; blocks 2, 4, 6, 8 on plane 0, 3, 9 on plane 1
    d = 0;
    plane2_st = ST_PROG_FAIL;
    send(0, RING_HOST_WR, OPK_PROGRAM, d, 2, 5, 1, 0, 0);
    send(1, RING_HOST_WR, OPK_PROGRAM, d, 4, 5, 1, 0, 0);
    send(2, RING_HOST_WR, OPK_PROGRAM, d, 3, 5, 1, 0, 0);
    send(3, RING_HOST_WR, OPK_PROGRAM, d, 3, 6, 1, 0, 0);
    send(4, RING_HOST_WR, OPK_PROGRAM, d, 6, 6, 1, 0, 0);
    send(5, RING_HOST_WR, OPK_PROGRAM, d, 8, 7, 1, 0, 0);
    send(6, RING_HOST_WR, OPK_PROGRAM, d, 9, 7, 1, 1, 0);
    exp_ops.push_back(op_code(OPK_PROGRAM, 0, 1, 2, CACHE_NONE));
    exp_ops.push_back(op_code(OPK_PROGRAM, 1, 0, 0, CACHE_NONE));
    exp_ops.push_back(op_code(OPK_PROGRAM, 3, 1, 4, CACHE_NONE));
    exp_ops.push_back(op_code(OPK_PROGRAM, 5, 0, 0, CACHE_NONE));
    exp_ops.push_back(op_code(OPK_PROGRAM, 6, 0, 0, CACHE_NONE));
    exp_st[2] = ST_PROG_FAIL;
    exp_st[4] = ST_PROG_FAIL;
    run_phase("programs");
    // reads to die 1
    d = 1;
    plane2_st = ST_OK;
    send(0, RING_HOST_RD, OPK_READ, d, 10, 1, 2, 0, 0);
    send(1, RING_HOST_RD, OPK_READ, d, 12, 2, 2, 0, 0);
    send(4, RING_HOST_RD, OPK_READ, d, 11, 1, 2, 0, 0);
    send(2, RING_HOST_RD, OPK_READ, d, 14, 3, 2, 0, 0);
    send(3, RING_HOST_RD, OPK_READ, d, 16, 4, 2, 0, 0);
    send(5, RING_HOST_RD, OPK_READ, d, 18, 9, 2, 0, 1);
    exp_ops.push_back(op_code(OPK_READ, 0, 1, 4, CACHE_NONE));
    exp_ops.push_back(op_code(OPK_READ, 1, 0, 0, CACHE_FIRST));
    exp_ops.push_back(op_code(OPK_READ, 2, 0, 0, CACHE_NEXT));
    exp_ops.push_back(op_code(OPK_READ, 3, 0, 0, CACHE_LAST));
    exp_ops.push_back(op_code(OPK_READ, 5, 0, 0, CACHE_NONE));
    run_phase("reads");
    // erases to die 0
    d = 0;
    plane2_st = ST_ERASE_FAIL;
    send(0, RING_MAINT, OPK_ERASE, d, 20, 0, 1, 0, 0);
    send(1, RING_MAINT, OPK_ERASE, d, 21, 3, 1, 0, 0);
    exp_ops.push_back(op_code(OPK_ERASE, 0, 1, 1, CACHE_NONE));
    exp_st[1] = ST_ERASE_FAIL;
    run_phase("erases");
    // the pairing hold (P7)
    hold_phase("hold", 0, 1000);
    hold_phase("bound", 1, 100);
    hold_phase("abort", 2, 5000);
    hold_phase("off", 3, 0);
    $display("MEASURE %s_%s pairs %0d chained_reads %0d", name, CFG_NAME, n_pairs, n_chained);
    if (fail_reason == "" && (n_pairs != 5 || n_chained != 3))
      fail($sformatf("%0d pairs and %0d chained reads, expected 5 and 3", n_pairs, n_chained));
    passed = (fail_reason == "");
  endtask
endclass
