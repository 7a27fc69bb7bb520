// bnf_sched_test_base: environment and run loop of the scheduler tests. Builds the ordering
// model, the monitor, the queue manager, DMA and recovery drivers and one sequencer agent per
// channel; resets the unit (inputs idle, the unit's state random before the first reset);
// then runs cycles: drivers drive one time unit after the rising edge, the monitor samples at
// the falling edge and feeds the model, and any model, monitor or bound-checker error ends the
// test. Traffic: n_cmds commands from gen_cmd() (random by the knobs; a test overrides it),
// resets in the middle when asked, then a drain in which every command must report and every
// tag come back. A test sets its knobs in configure() and its own pass conditions in
// check_end(), which must show that the test exercised what it is about.
class bnf_sched_test_base;
  string             name;
  sched_vif_t        vif;
  bnf_sched_knobs    kn;
  bnf_sched_model    model;
  bnf_sched_tags     tags;
  bnf_sched_mon      mon;
  bnf_sched_cmd_drv  qm;
  bnf_sched_stg_drv  dma;
  bnf_sched_rc_drv   rc;
  bnf_sched_cs_agent cs                                                                 [NUM_CH];
  longint            cycle;
  int                n_created;
  int                cw_per_page;
  int                stall_max;
  int                disable_at;  // traffic cycle at which cfg_enable drops (-1: never)
  int                disable_len;
  string             fail_reason;

  localparam int DRAIN_LIMIT = 50000;
  // drained cycles a head free to leave may wait: every queue head of its channel's dies once,
  // at the channel's turn and hold
  localparam int LEAVE_MAX = 4 * DIES_PER_CH * (NUM_CH + 8) + 64;

  function new(string name, sched_vif_t vif);
    this.name = name;
    this.vif = vif;
    kn = new();
    cw_per_page = 4;
    disable_at = -1;
    disable_len = 0;
    fail_reason = "";
    // A channel waits for the other channels' turns (one channel per cycle) and its own hold.
    stall_max = 2 * NUM_CH + 16;
  endfunction

  virtual function void configure();
  endfunction

  virtual function string check_end();
    return "";
  endfunction

  function void build();
    model = new(NUM_CH, DIES_PER_CH, NUM_TAGS);
    model.trace = $test$plusargs("sched_trace");
    // The requirements' same-block order (no command reaches the die before an older live
    // command to its block) is checked on every operation, on top of the page's rules.
    model.check_block_order = 1'b1;
    tags  = new();
    mon   = new(vif, model, tags);
    qm    = new(vif, tags, mon, kn);
    dma   = new(vif, tags, mon, kn);
    rc    = new(vif, tags, mon, kn);
    for (int c = 0; c < NUM_CH; c++) cs[c] = new(vif, tags, mon, kn, c);
  endfunction

  // A random command for tag t (by the knobs); null to offer nothing now.
  virtual function bnf_sched_cmd gen_cmd(int t);
    bnf_sched_cmd c;
    int w;
    int r;
    c = new();
    c.tag = t;
    c.die = kn.die_lo + $urandom_range(kn.die_hi - kn.die_lo);
    c.row = {12'($urandom_range(kn.n_blocks - 1)), 8'($urandom)};
    c.code = $urandom_range(NUM_CODES - 1);
    c.faddr = 8'($urandom);
    c.fdata = $urandom;
    c.nopair = 1'($urandom);
    c.nocache = 1'($urandom);
    w = kn.w_hrd + kn.w_brd + kn.w_wr + kn.w_er + kn.w_maint;
    r = $urandom_range(w - 1);
    if (r < kn.w_hrd) begin
      c.kind = OPK_READ;
      c.ring = RING_HOST_RD;
    end else if (r < kn.w_hrd + kn.w_brd) begin
      c.kind = OPK_READ;
      c.ring = RING_BG;
    end else if (r < kn.w_hrd + kn.w_brd + kn.w_wr) begin
      c.kind = OPK_PROGRAM;
      c.ring = $urandom_range(1) ? RING_HOST_WR : RING_BG;
    end else if (r < kn.w_hrd + kn.w_brd + kn.w_wr + kn.w_er) begin
      c.kind = OPK_ERASE;
      c.ring = RING_MAINT;
    end else begin
      c.kind = OPK_RESET + $urandom_range(OPK_SET_FEAT - OPK_RESET);
      c.ring = RING_MAINT;
    end
    fill_plan(c);
    return c;
  endfunction

  // Codeword range, staging, abort and re-read plan of a command, by the knobs.
  function void fill_plan(bnf_sched_cmd c);
    if (c.kind == OPK_READ) begin
      c.cws = $urandom_range(cw_per_page - 1);
      c.cwc = 1 + $urandom_range(cw_per_page - 1 - c.cws);
    end else if (c.kind == OPK_PROGRAM) begin
      c.cws = 0;
      c.cwc = cw_per_page;
    end else begin
      c.cws = 0;
      c.cwc = 0;
    end
    c.stg_start = kn.stg_start_max;
    c.stg_gap = kn.stg_gap_max;
    c.stg_err_at = ($urandom_range(99) < kn.stg_err_pct) ? $urandom_range(c.cwc - 1) : -1;
    c.abort_dly = ($urandom_range(99) < kn.abort_pct) ? $urandom_range(kn.abort_dly_max) : -1;
    c.n_rr = (c.kind == OPK_READ && $urandom_range(99) < kn.rr_pct) ?
        1 + $urandom_range(kn.rr_max - 1) : 0;
  endfunction

  // Offer the next command when the queue manager has room.
  function void feed();
    int t;
    bnf_sched_cmd c;
    if (n_created >= kn.n_cmds || qm.pending.size() > 0 || tags.n_used() >= kn.max_tags) return;
    t = tags.alloc();
    if (t < 0) return;
    c = gen_cmd(t);
    if (c == null) return;
    tags.start(t, c);
    qm.pending.push_back(c);
    n_created++;
  endfunction

  function void idle_inputs();
    vif.qm_cmd_valid = 1'b0;
    vif.qm_abort_valid = 1'b0;
    vif.sd_done_ready = 1'b0;
    vif.dh_stg_valid = 1'b0;
    vif.rc_rd_valid = 1'b0;
    vif.rc_cw_valid = 1'b0;
    vif.rc_cw_ready = 1'b0;
    vif.sd_rd_drop_ready = 1'b0;
    vif.sd_free_ready = 1'b0;
    vif.sd_op_ready = '0;
    vif.cs_done_valid = '0;
    vif.cs_ctx_busy = '0;
  endfunction

  function bit has_error();
    if (model.n_err != 0) begin
      fail_reason = model.first_err;
      return 1'b1;
    end
    if (mon.n_err != 0) begin
      fail_reason = mon.first_err;
      return 1'b1;
    end
    if (bnf_chk_pkg::chk_errors != 0) begin
      fail_reason = $sformatf("cycle %0d: bound checker: %s", cycle, bnf_chk_pkg::chk_first_msg);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reset for len cycles: the unit and the testbench forget all traffic.
  task do_reset(int len);
    @(posedge vif.clk);
    #1;
    vif.rst_n = 1'b0;
    idle_inputs();
    repeat (len) @(posedge vif.clk);
    #1;
    vif.rst_n = 1'b1;
    model.reset();
    tags.reset();
    mon.reset();
    qm.reset();
    dma.reset();
    rc.reset();
    for (int c = 0; c < NUM_CH; c++) cs[c].reset();
  endtask

  // One cycle; false when an error ended the test.
  task step(output bit ok);
    int done_tags[$];
    bit [63:0] ctxb;
    bit [31:0] opb;
    @(posedge vif.clk);
    #1;
    cycle++;
    tags.release_done();
    feed();
    vif.cfg_enable = !(disable_at >= 0 && cycle >= disable_at && cycle < disable_at + disable_len);
    for (int c = 0; c < NUM_CH; c++) cs[c].drive(cycle);
    for (int c = 0; c < NUM_CH; c++) begin
      int t;
      t = cs[c].offered_tag();
      if (t >= 0) done_tags.push_back(t);
    end
    qm.drive(cycle, done_tags);
    dma.drive(cycle);
    rc.drive(cycle);
    @(negedge vif.clk);
    mon.sample(cycle);
    ctxb = 64'(vif.cs_ctx_busy);
    opb  = 32'(vif.sd_op_valid);
    model.end_cycle(ctxb, opb, vif.cfg_enable, stall_max);
    model.sp_end_cycle(64'(opb));
    model.progress(vif.sd_done_ready && vif.sd_rd_drop_ready && !vif.sd_free_valid, LEAVE_MAX);
    ok = !has_error();
    if (ok && cycle > kn.max_cycles) begin
      fail_reason = $sformatf("watchdog: %0d cycles; %s", cycle, model.pending_str());
      ok = 1'b0;
    end
  endtask

  function bit all_done();
    return (n_created >= kn.n_cmds) && (tags.n_used() == 0) && model.idle() &&
        (qm.pending.size() == 0);
  endfunction

  // Run the traffic of one phase (n_cmds commands) and drain it; false on an error.
  task run_phase(output bit ok);
    longint drain_start;
    int reset_at[$];
    n_created = 0;
    for (int r = 0; r < kn.resets; r++)
      reset_at.push_back(int'(cycle) + 2000 + $urandom_range(8000));
    reset_at.sort();
    drain_start = -1;
    ok = 1'b1;
    while (ok && !all_done()) begin
      if (reset_at.size() > 0 && cycle >= reset_at[0]) begin
        void'(reset_at.pop_front());
        $display("%s: reset at cycle %0d with %0d tags in use", name, cycle, tags.n_used());
        do_reset(2 + $urandom_range(10));
        // commands lost with the reset are not counted
        continue;
      end
      step(ok);
      if (n_created >= kn.n_cmds && drain_start < 0) drain_start = cycle;
      if (ok && drain_start >= 0 && cycle - drain_start > DRAIN_LIMIT) begin
        fail_reason = $sformatf(
            "drain: not idle %0d cycles after the last command; %s; tags:%s",
            DRAIN_LIMIT,
            model.pending_str(),
            tags.busy_str()
        );
        ok = 1'b0;
      end
    end
  endtask

  virtual task body(output bit ok);
    run_phase(ok);
  endtask

  task run(output bit passed);
    bit ok;
    string why;
    build();
    configure();
    // overrides for reproducing a case by hand
    void'($value$plusargs("n_cmds=%d", kn.n_cmds));
    void'($value$plusargs("abort_rr_pct=%d", kn.abort_rr_pct));
    void'($value$plusargs("abort_done_pct=%d", kn.abort_done_pct));
    void'($value$plusargs("abort_pct=%d", kn.abort_pct));
    idle_inputs();
    vif.cfg_enable = 1'b1;
    vif.cfg_mp_en = 1'b0;
    vif.cfg_pair_hold = 16'd16384;
    vif.cfg_cache_en = 1'b0;
    vif.cfg_susp_en = 1'(kn.sp_en);
    vif.cfg_age_limit = 16'(kn.age_limit);
    vif.cfg_susp_reads = 8'(kn.sp_reads);
    vif.cfg_susp_time = 16'(kn.sp_time);
    model.sp_cfg(kn.sp_en != 0, kn.sp_reads, kn.sp_time);
    cycle = 0;
    do_reset(5);
    body(ok);
    passed = ok;
    if (ok) begin
      why = check_end();
      if (why != "") begin
        fail_reason = why;
        passed = 1'b0;
      end
    end
    report();
  endtask

  function void report();
    $display("%s: %0d cycles, %0d commands sent, %0d ops", name, cycle, qm.n_sent, model.n_ops);
    $display("%s: ops by class: host read %0d, background read %0d, write %0d, erase %0d", name,
             model.n_ops_cls[0], model.n_ops_cls[1], model.n_ops_cls[2], model.n_ops_cls[3]);
    $display("%s: %0d re-read ops (%0d soft), %0d re-read requests", name, model.n_rr_ops,
             model.n_soft_ops, rc.n_req);
    $display("%s: leaves: aborted %0d, staging error %0d, offline %0d", name, model.n_leave_abort,
             model.n_leave_stg, model.n_leave_offline);
    $display("%s: drops: %0d after a done, %0d leaving", name, model.n_drop_done,
             model.n_drop_leave);
    $display("%s: %0d aborts (%0d at a done, %0d met an issue in flight)", name, qm.n_aborts,
             qm.n_abort_at_done, model.n_abort_race);
    $display("%s: %0d staging reports, %0d late ones; %0d slots freed by the scheduler", name,
             dma.n_reports, model.n_stale_stg, model.n_free);
    $display("%s: %0d commands waited on a predecessor, longest chain %0d", name, model.n_pred,
             model.max_chain);
    $display("%s: %0d reads released at a read's issue, %0d behind a read on the die", name,
             model.n_rar_issue, model.n_rar_ins);
    $display("%s: %0d leaves while an older command of the block was on the die", name,
             model.n_leave_early);
    $display("%s: %0d contended picks, %0d write or erase picks over an eligible host read", name,
             model.n_contended, model.n_aged_win);
    $display("%s: %0d cycles with two or more dies of a channel ready", name, model.n_multi_ready);
    $display("%s: %0d dies brought back online by a die reset", name, model.n_online);
    $display("%s: %0d codeword reports; %0d programs or erases issued after waiting for a read %s",
             name, model.n_cw_rep, model.n_rcv_hold, "in recovery");
    $display("%s: %0d reads placed behind a program or erase (%0d uncertain)", name,
             model.n_placed, model.n_dual);
    $display("MEASURE %s_%s max_wait_cycles host_read %0d background_read %0d write %0d erase %0d",
             name, CFG_NAME, model.max_wait[0], model.max_wait[1], model.max_wait[2],
             model.max_wait[3]);
    $display("MEASURE %s_%s max_picks_passed_over %0d (bound %0d)", name, CFG_NAME,
             model.max_waits, DIES_PER_CH);
    $display("MEASURE %s_%s max_done_wait %0d, max_rereads_in_use %0d of %0d", name, CFG_NAME,
             mon.done_wait_max, model.max_rr_live, NRR);
  endfunction
endclass
