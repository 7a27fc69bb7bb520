// abort: abort by command id at every stage of a command's life.
//
// Stages (Queue manager page, section Abort; Interfaces page, "Abort broadcast"; Basalt-NFC
// architecture, errors and abort): a read still in its ring (fetch disabled by CTRL.enable) is
// not found (ABORT_STATUS.sts_abort_found 0) and runs normally; a read waiting in the tag table
// for its same-block predecessor (a long program) is removed once the program's array operation
// ends (Die scheduler page, rule 7) and a read queued at that busy die at once, both without an
// array read, while a read queued beside them completes OK; a read aborted early and late in
// its data-out on the PHY; a program aborted while its host data is read (long AXI read
// latency) is never programmed; and the corner case of the requirements: a read whose codewords
// no decoder can correct sits in the decoders while the recovery controller's re-read for it is
// queued on its die, which a long erase submitted once the read is on the die holds busy
// (suspend off): the re-read is removed (the die never reads the page again) and the read
// completes ABORTED before the erase ends. A command already completed is not found. Each
// aborted command completes exactly once (the scoreboard rejects a second completion), with
// ABORTED and the reference model's prediction for its stage (bnf_tlm_abort); no write of its
// data or records reaches host memory after its completion entry (the AXI memory model's write
// record); its error-log record matches the model; once idle every buffer slot is free
// (POOL.sts_pool_free), and afterwards NUM_TAGS reads held outstanding together complete with
// every tag of the table. Pairing, cache chaining and suspend are off (SCHED_CTRL), so that
// queued operations stay queued.
// Parts (+PART): 0 the stages in the scheduler, in the ring, in data-out and in staging; 1 the
// re-read stage and the NUM_TAGS reads; each part checks the host writes and the error log of
// its own aborts.
class bnf_test_abort extends bnf_test_base;

  localparam int CW_WORDS = CW_BYTES_MAX / 2;  // PHY words of the longest codeword

  typedef struct {
    bnf_desc d;
    int      stage;
    realtime t_abort;
  } ab_t;

  ab_t           aborted[$];
  bnf_tlm_errlog lm;
  int            die_a;
  int            die_b;
  int            row0;

  function new(bnf_env env);
    super.new("abort", env);
    lm = new();
  endfunction

  function bnf_tlm_pred find_pred(bnf_desc d);
    foreach (env.sb.pend[i]) if (env.sb.pend[i].d == d) return env.sb.pend[i];
    return null;
  endfunction

  // Aborts d; it must be found (found_exp) and, when found, complete as bnf_tlm_abort predicts.
  task abort_at(bnf_desc d, int stage, bit found_exp, bit on_die);
    bit found;
    bnf_tlm_pred p;
    realtime t0;
    p  = find_pred(d);
    t0 = $realtime;
    env.fw.abort_cmd(d.cid, found);
    bnf_report::info(1, name, $sformatf(
                     "abort of %s at stage %0d: found %0b at core cycle %0d",
                     d.sprint(),
                     stage,
                     found,
                     env.ctl_vif.cycle
                     ));
    if (found !== found_exp) begin
      fail($sformatf(
           "abort of %s at stage %0d: sts_abort_found %0b, expected %0b",
           d.sprint(),
           stage,
           found,
           found_exp
           ));
      return;
    end
    env.cov.cg_abort.sample(stage, found ? 8'h0A : 8'h00);
    if (!found) return;
    if (p == null) begin
      fail($sformatf("abort of %s: the command was no longer outstanding", d.sprint()));
      return;
    end
    bnf_tlm_abort::expect_aborted(env.model, p, on_die);
    aborted.push_back('{d, stage, t0});
  endtask

  // Counts the PHY data-out words of die until n have passed (or a time-out).
  task wait_dout_words(int die, int n, output bit ok);
    int c;
    int ce;
    int k;
    int t;
    c  = die / DIES_PER_CH;
    ce = die % DIES_PER_CH;
    k  = 0;
    t  = 0;
    ok = 1'b0;
    while (k < n && t < 2_000_000) begin
      @(env.phy_vif[c].cb);
      t++;
      if (env.phy_vif[c].cb.ren === 1'b1 && env.phy_vif[c].cb.ce_n[ce] === 1'b0) k++;
    end
    ok = k >= n;
  endtask

  // Once idle: every slot back in the pool.
  task idle_check(string when);
    int n;
    wait_all(4_000_000);
    if (failed()) return;
    env.wait_cycles(400);
    env.fw.pool_free(n);
    if (n != BUF_SLOTS)
      fail($sformatf("%s: %0d slots free when idle, expected %0d", when, n, BUF_SLOTS));
  endtask

  // In the tag table behind a same-block predecessor, and queued at the busy die. The
  // Die scheduler page (rule 7): an aborted entry leaves its queue once it is at the head and
  // its predecessor wait is clear, so the read behind the program completes ABORTED after the
  // program's array operation, and the background read queued at the busy die at once. The
  // host read behind the first one runs after the program and completes OK.
  task stage_sched();
    bnf_desc p;
    bnf_desc v;
    bnf_desc q;
    bnf_desc c;
    bit ok;
    int reads0;
    env.dies[die_a].t_prog = 40000;
    p = env.new_program(RING_HOST_WR, die_a, env.make_row(410, 0));
    env.submit(p);
    // the program must be on the die before the reads arrive
    for (int t = 0; t < 4000 && env.dies[die_a].state() != DS_PROGRAM; t++) env.wait_cycles(20);
    if (env.dies[die_a].state() != DS_PROGRAM) begin
      fail("the long program never reached the die");
      return;
    end
    v = env.new_read(RING_HOST_RD, die_a, env.make_row(410, 0), 0, 2);
    env.submit(v);
    q = env.new_read(RING_BG, die_a, row0, 1, 2);
    env.submit(q);
    // c reads q's page: a block's order is the order in which it takes commands in, whatever
    // the rings, so c is submitted once q has been taken in, to be its successor
    env.wait_cycles(600);
    c = env.new_read(RING_HOST_RD, die_a, row0, 0, 3);
    env.submit(c);
    env.wait_cycles(1500);
    reads0 = env.dies[die_a].n_reads;
    abort_at(v, bnf_tlm_abort::STG_PRED, 1'b1, 1'b0);
    abort_at(q, bnf_tlm_abort::STG_QUEUED, 1'b1, 1'b0);
    env.wait_cid(q.cid, 20_000, ok);
    if (!ok) fail("the read queued at the busy die did not complete on its abort");
    if (env.completed.exists(int'(p.cid)))
      fail("the program completed before the read queued behind it; the test lost its window");
    idle_check("after the scheduler-stage aborts");
    if (env.dies[die_a].n_reads != reads0 + 1)
      fail($sformatf(
           "%0d array reads on the die after the aborts, expected 1 (the OK read)",
           env.dies[die_a].n_reads - reads0
           ));
    env.dies[die_a].t_prog = 1200;
  endtask

  // In the ring: not found; then completed: not found.
  task stage_ring();
    bnf_desc x;
    bit ok;
    env.fw.enable(1'b0);
    x = env.new_read(RING_HOST_RD, die_b, row0, 0, 2);
    env.submit(x);
    env.wait_cycles(300);
    abort_at(x, bnf_tlm_abort::STG_RING, 1'b0, 1'b0);
    env.fw.enable(1'b1);
    env.wait_cid(x.cid, 400_000, ok);
    if (!ok) fail("the read aborted in its ring did not complete");
    abort_at(x, bnf_tlm_abort::STG_DONE, 1'b0, 1'b0);
    env.wait_cycles(3000);
    idle_check("after the ring-stage abort");
  endtask

  // During the read's data-out on the PHY, after n data-out words: early (codeword 1 on the
  // bus) or late (codeword 3 on the bus, the first ones decoded and on their way to the host).
  task stage_data_out(int n);
    bnf_desc d;
    bit ok;
    d = env.new_read(RING_HOST_RD, die_b, row0, 0, 4);
    env.submit(d);
    wait_dout_words(die_b, n, ok);
    if (!ok) begin
      fail("the read's data-out never started");
      return;
    end
    abort_at(d, bnf_tlm_abort::STG_DATA_OUT, 1'b1, 1'b1);
    idle_check("after the data-out abort");
  endtask

  // During program staging: the host data read takes long.
  task stage_staging();
    bnf_desc s;
    int n_ar0;
    int progs0;
    n_ar0 = env.mem.n_ar;
    progs0 = env.dies[die_b].n_progs;
    env.mem.rd_lat_min = 3000;
    env.mem.rd_lat_max = 3000;
    s = env.new_program(RING_HOST_WR, die_b, env.make_row(404, 0));
    env.submit(s);
    for (int t = 0; t < 2000 && env.mem.n_ar < n_ar0 + 2; t++) env.wait_cycles(10);
    if (env.mem.n_ar < n_ar0 + 2) begin
      fail("the program's host data read never started");
      return;
    end
    env.wait_cycles(200);
    if (env.completed.exists(int'(s.cid))) begin
      fail("the program completed before its abort; the test lost its window");
      return;
    end
    abort_at(s, bnf_tlm_abort::STG_STAGING, 1'b1, 1'b0);
    idle_check("after the staging abort");
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    if (env.dies[die_b].n_progs != progs0) fail("the program aborted in staging was confirmed");
    if (env.dies[die_b].is_programmed(env.make_row(404, 0)))
      fail("the program aborted in staging holds data on the die");
  endtask

  // The corner case: codewords in the decoders, the re-read queued on a die held by an erase.
  task stage_reread();
`ifdef BNF_GLS
    gls_unavailable("stage_reread");
`else
    bnf_desc v;
    bnf_desc e;
    bit ok;
    int reads0;
    int erases0;
    int t;
    v = env.new_read(RING_HOST_RD, die_a, env.make_row(402, 0), 0, 2);
    e = env.new_erase(RING_MAINT, die_a, env.make_row(420, 0));
    // Long enough to cover the decoders' two tiers of the first codeword at both
    // configurations (about 47,000 core cycles from the read's submission at enterprise-8ch
    // with the raised limits, 95,000 at boot-2ch).
    env.dies[die_a].t_bers = 120000;
    env.err.mode = ERR_FIXED;
    for (int o = -8; o <= 8; o++) env.err.fixed_n[o] = 600;
    erases0 = env.dies[die_a].n_erases;
    reads0  = env.dies[die_a].n_reads;
    env.submit(v);
    // The erase is submitted once the read is on the die. Submitted together, the two commands
    // of different rings reach the scheduler in the order of the ring arbitration (a round's
    // credit may go to the erase ring first), and an erase that finds the die idle starts at
    // once, so the read would run only after it (suspend is off) and its re-read would find an
    // idle die.
    for (t = 0; t < 400_000 && env.dies[die_a].n_reads == reads0; t++) @(env.ctl_vif.cb);
    if (env.dies[die_a].n_reads == reads0) begin
      fail("the uncorrectable read never reached its die");
      return;
    end
    bnf_report::info(1, name, $sformatf(
                     "array read on the die %0d cycles after the read's submission",
                     env.ctl_vif.cycle - v.submit_cycle
                     ));
    env.submit(e);
    // the first re-read request accepted by the scheduler
    t = 0;
    while (t < 2_000_000 && !(bnf_tb.u_dut.rc_rd_valid === 1'b1 &&
                              bnf_tb.u_dut.rc_rd_ready === 1'b1)) begin
      @(env.ctl_vif.cb);
      t++;
    end
    bnf_report::info(1, name, $sformatf(
                     "re-read accepted %0d cycles after the read: die state %0d, %s%0d",
                     env.ctl_vif.cycle - v.submit_cycle,
                     env.dies[die_a].state(),
                     "erases started ",
                     env.dies[die_a].n_erases - erases0
                     ));
    env.wait_cycles(20);
    if (t >= 2_000_000) begin
      fail("no re-read was requested for the uncorrectable read");
      return;
    end
    if (env.dies[die_a].state() != DS_ERASE) begin
      fail($sformatf(
           "the die is in state %0d, not erasing, when the re-read is queued %0d cycles %s%0d",
           env.dies[die_a].state(),
           env.ctl_vif.cycle - v.submit_cycle,
           "after the read (the test lost its window); erases started: ",
           env.dies[die_a].n_erases - erases0
           ));
      return;
    end
    if ((bnf_tb.u_dut.bf_code_busy | bnf_tb.u_dut.ms_code_busy) == 0) begin
      fail("no decoder holds a job when the re-read is queued (the test lost its window)");
      return;
    end
    reads0 = env.dies[die_a].n_reads;
    abort_at(v, bnf_tlm_abort::STG_REREAD, 1'b1, 1'b1);
    env.wait_cid(v.cid, 400_000, ok);
    if (!ok) fail("the read with a queued re-read did not complete on its abort");
    if (env.completed.exists(int'(e.cid)))
      fail("the erase holding the die completed before the aborted read");
    idle_check("after the re-read abort");
    if (env.dies[die_a].n_reads != reads0)
      fail($sformatf(
           "the die read %0d times after the abort: the queued re-read ran",
           env.dies[die_a].n_reads - reads0
           ));
    env.err.mode = ERR_ZERO;
    env.err.fixed_n.delete();
    env.dies[die_a].t_bers = 1500;
`endif
  endtask

  // Time of the write of the completion entry of d (record_writes), or -1.
  function realtime cpl_write_ns(bnf_desc d);
    bnf_cpl c;
    longint unsigned a;
    realtime t0;
    if (!env.cpl_of.exists(int'(d.cid))) return -1.0;
    c  = env.cpl_of[int'(d.cid)];
    a  = env.fw.cq_base + 16 * c.cq_index;
    t0 = $realtime - CLK_PERIOD_NS * real'(env.ctl_vif.cycle - d.submit_cycle);
    foreach (env.mem.wr_log[i])
    if (env.mem.wr_log[i].addr == a && env.mem.wr_log[i].time_ns >= t0)
      return env.mem.wr_log[i].time_ns;
    return -1.0;
  endfunction

  // No write of an aborted command's host buffers after its completion entry.
  task check_writes();
    foreach (aborted[i]) begin
      bnf_desc d;
      realtime tc;
      realtime tw;
      int n;
      d  = aborted[i].d;
      tc = cpl_write_ns(d);
      if (tc < 0) begin
        fail($sformatf("no completion entry write recorded for %s", d.sprint()));
        continue;
      end
      // Informative: the specification sets no bound on the abort's drain time.
      n = int'((tc - aborted[i].t_abort) / CLK_PERIOD_NS);
      bnf_report::info(
          0, name, $sformatf(
          "MEASURE abort stage %0d: ABORT write to completion entry %0d cycles", aborted[i].stage, n
          ));
      if (d.opc != DOP_READ) continue;
      tw = env.mem.last_write_ns(d.daddr, d.daddr + SECTOR_DATA_BYTES * d.cw_count);
      if (env.mem.last_write_ns(d.maddr, d.maddr + META_REC_BYTES * d.cw_count) > tw)
        tw = env.mem.last_write_ns(d.maddr, d.maddr + META_REC_BYTES * d.cw_count);
      bnf_report::info(1, name, $sformatf(
                       "%s: last host write %0t, completion entry %0t", d.sprint(), tw, tc));
      if (tw > tc)
        fail($sformatf(
             "%s: host write %0d cycles after its completion entry",
             d.sprint(),
             int'((tw - tc) / CLK_PERIOD_NS)
             ));
    end
  endtask

  // The error log holds the records the model predicts (the aborted commands').
  task check_log();
    int cnt;
    logic [127:0] r;
    bnf_tlm_errlog::rec_t e;
    logic [31:0] v;
    longint ofs;
    string s;
    env.fw.cycles_lo(v);
    ofs = longint'(env.ctl_vif.cycle) - longint'(v);
    lm.sync(env.sb.done_q, env.sb.done_cpl);
    env.fw.log_count(cnt);
    if (cnt != lm.held.size())
      fail($sformatf("LOG_COUNT %0d, the model holds %0d records", cnt, lm.held.size()));
    for (int i = 0; i < cnt; i++) begin
      env.fw.read_log_entry(1'b1, r);
      if (!lm.pop(e)) begin
        fail("more log records than the model holds");
        return;
      end
      s = lm.compare(r, e, ofs);
      if (s != "") fail($sformatf("log %s: %032h:%s", e.what, r, s));
    end
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] !== lm.err_status)
      fail($sformatf("ERR_STATUS %03h, expected %03h", v[11:0], lm.err_status));
  endtask

  // NUM_TAGS reads held outstanding together complete with every tag.
  task check_tags();
    bnf_desc q[$];
    bit seen[int];
    env.set_array_times(4000, 1200, 1500);
    for (int i = 0; i < NUM_TAGS; i++) begin
      bnf_desc d;
      d = env.new_read(RING_HOST_RD, i % NUM_DIES, row0, i % 4, 1);
      env.submit(d);
      q.push_back(d);
    end
    wait_all(4_000_000);
    if (failed()) return;
    foreach (q[i]) seen[env.cpl_of[int'(q[i].cid)].tag()] = 1'b1;
    if (seen.size() != NUM_TAGS)
      fail($sformatf(
           "%0d reads held together used %0d distinct tags, expected %0d",
           NUM_TAGS,
           seen.size(),
           NUM_TAGS
           ));
    bnf_report::info(
        0, name, $sformatf(
        "MEASURE abort: %0d aborts, %0d tags used afterwards", aborted.size(), seen.size()));
  endtask

  virtual task body();
    env.set_array_times(400, 1200, 1500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 85);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    env.mem.wr_lat_min = 4;
    env.mem.wr_lat_max = 30;
    env.mem.record_writes = 1'b1;
    env.fw.cw_per_page = 4;
    env.fw.mp_en = 1'b0;
    env.fw.cache_en = 1'b0;
    env.fw.susp_en = 1'b0;
    // At enterprise-8ch the decoders give up on a codeword within the data-out of the next one
    // at the default iteration limits, so the re-read of the corner case would reach the die
    // before the erase that is to hold it: the limits are raised (every other read is clean).
    if (NUM_TAGS >= 64) begin
      env.fw.bf_max_iter = 63;
      env.fw.ms_max_iter = 63;
    end
    init_env();
    if (failed()) return;
    die_a = 0;
    die_b = NUM_DIES - 1;
    row0  = env.make_row(400, 0);
    for (int d = 0; d < NUM_DIES; d++) env.submit(env.new_program(RING_HOST_WR, d, row0));
    env.submit(env.new_program(RING_BG, die_a, env.make_row(402, 0)));
    wait_all(4_000_000);
    if (failed()) return;
    if (in_part(0)) begin
      stage_sched();
      if (failed()) return;
      stage_ring();
      if (failed()) return;
      stage_data_out(CW_WORDS + CW_WORDS / 2);
      if (failed()) return;
      stage_data_out(3 * CW_WORDS + CW_WORDS / 2);
      if (failed()) return;
      stage_staging();
      if (failed()) return;
    end
    if (in_part(1)) stage_reread();
    if (failed()) return;
    check_writes();
    check_log();
    if (failed() || !in_part(1)) return;
    check_tags();
  endtask

endclass
