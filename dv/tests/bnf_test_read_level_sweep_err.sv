// read_level_sweep_err: sweeps that are refused, aborted, failed, held back or cut by reset
// (the Read-level tracking page, "Sweep command").
//
// Set-up of every part: the settings of the sweep tests (bnf_test_read_level_sweep_base),
// every code loaded but the last, one page of two codewords on each of dies 0 .. 3 in a
// block group with a drift of its own. Parts (+PART=<k>; without it all run in order):
//   0 invalid: sweeps on the host-read, host-write and background rings, cw_count 0 and 2,
//     cw_start CW_PER_PAGE and 7, the unloaded code, a code index not below NUM_CODES (boot),
//     result addresses 16 past a 32-byte boundary and with a bit above AXI_AW, nonzero reserved
//     fields (word 3, words 6-7, word 2 [23:16], word 8 XOR mode and count): each completes
//     INVALID (also in the model), no die sees a bus cycle, no result area is written, the
//     entry keeps its value; then a valid sweep of the same page completes as the model says.
//   1 abort: an entry set through RLT_TRK; a sweep with apply aborted once its first array
//     read is on the die: ABORTED exactly once, fewer array reads of the row than sets,
//     no result area, the entry unchanged; a sweep queued behind a long erase of its die,
//     aborted before it starts: ABORTED, no array read of its row; then a sweep of the same
//     codeword completes as the model says (nothing of the aborted collection is left).
//   2 offline: a read stuck busy on every attempt takes its die offline (TIMEOUT); a sweep to
//     the die completes DIE_OFFLINE with no bus cycle on the die, no result area, the entry
//     unchanged; a die reset brings it back, and a sweep completes as the model says.
//   3 suspend: a long program on a die, a read of another block of the die (it suspends the
//     program), and while the program is suspended a sweep of a third block of the die: the
//     sweep's first array read must come after the program's resume and end, and the program
//     is suspended once; every command completes as the model says.
//   4 reset: entries set through RLT_TRK, sweeps with apply and result areas on every die of
//     the set-up with a read and a program beside them; the block is reset once a sweep has
//     read; no completion of before the reset may come afterwards (the scoreboard), no result
//     area is written after the reset, every entry reads back empty after re-initialization,
//     and new sweeps of the same groups complete and apply as the model says, with a tracked
//     read of each group after them.
class bnf_test_read_level_sweep_err extends bnf_test_read_level_sweep_base;

  localparam int ND = 4;
  localparam real DRIFT[ND] = '{-2.0, 2.0, -3.0, 1.0};

  int die[ND];
  int grp[ND];
  int row[ND];

  function new(bnf_env env);
    super.new("read_level_sweep_err", env);
  endfunction

  function int bus_all();
    int n;
    n = 0;
    foreach (env.dies[d]) n += env.dies[d].n_bus;
    return n;
  endfunction

  // A sweep that must complete with status st: the model must agree before it is submitted.
  task submit_expect(bnf_desc d, logic [7:0] st, string what);
    bnf_tlm_pred p;
    submit_sweep(d);
    p = pend_of(d);
    if (p == null) fail($sformatf("%s: %s has no prediction", what, d.sprint()));
    else if (p.status != st)
      fail(
          $sformatf(
          "%s: the model predicts status %02h for %s, expected %02h", what, p.status, d.sprint(), st
          ));
  endtask

  // Part 0: invalid sweeps.
  task part_invalid();
    bnf_desc q[$];
    bnf_desc d;
    int b0;
    int rings[3];
    rings = '{RING_HOST_RD, RING_HOST_WR, RING_BG};
    set_entry(die[0], grp[0], 1'b1, 3);
    foreach (rings[i]) begin
      d = new_sweep(die[0], row[0], 0, 1'b1);
      d.ring = rings[i];
      q.push_back(d);
    end
    d = new_sweep(die[0], row[0], 0, 1'b1);
    d.cw_count = 0;
    q.push_back(d);
    d = new_sweep(die[0], row[0], 0, 1'b1);
    d.cw_count = 2;
    q.push_back(d);
    d = new_sweep(die[0], row[0], env.fw.cw_per_page, 1'b1);
    q.push_back(d);
    d = new_sweep(die[0], row[0], 7, 1'b1);
    q.push_back(d);
    d = new_sweep(die[0], row[0], 0, 1'b1);
    d.code = NUM_CODES - 1;
    q.push_back(d);
    if (NUM_CODES < 4) begin
      d = new_sweep(die[0], row[0], 0, 1'b1);
      d.code = 3;
      q.push_back(d);
    end
    d = new_sweep(die[0], row[0], 0, 1'b1);
    d.daddr += 16;
    q.push_back(d);
    d = new_sweep(die[0], row[0], 0, 1'b1);
    d.daddr |= 64'h1 << AXI_AW;
    q.push_back(d);
    d = new_sweep(die[0], row[0], 0, 1'b1);
    d.fdata = 32'h0000_0001;
    q.push_back(d);
    d = new_sweep(die[0], row[0], 0, 1'b1);
    d.maddr = 64'h0000_3000_0000;
    q.push_back(d);
    d = new_sweep(die[0], row[0], 0, 1'b1);
    d.faddr = 8'h89;
    q.push_back(d);
    d = new_sweep(die[0], row[0], 0, 1'b1);
    d.xmode = XMODE_MEMBER;
    q.push_back(d);
    d = new_sweep(die[0], row[0], 0, 1'b1);
    d.xcnt = 1;
    q.push_back(d);
    b0 = bus_all();
    foreach (q[i]) begin
      submit_expect(q[i], ST_INVALID, $sformatf("invalid sweep %0d", i));
      if (failed()) return;
    end
    wait_all(plusarg_int("MAX_CYCLES", 500_000));
    if (failed()) return;
    foreach (q[i]) check_sweep(q[i]);
    if (bus_all() != b0)
      fail($sformatf(
           "%0d bus cycles on the dies during the invalid sweeps, expected none", bus_all() - b0));
    check_entry("after the invalid sweeps", die[0], grp[0]);
    $display("MEASURE %s invalid sweeps: %0d INVALID, %0d bus cycles", name, q.size(),
             bus_all() - b0);
    if (failed()) return;
    d = new_sweep(die[0], row[0], 1, 1'b1);
    submit_expect(d, ST_OK, "valid sweep after the invalid ones");
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    if (failed()) return;
    check_sweep_ones();
    check_sweep(d);
    check_entry("after the valid sweep", die[0], grp[0]);
    $display("MEASURE %s valid sweep after the invalid ones: %s", name, env.model.rl.sprint(
             int'(d.cid)));
  endtask

  // Part 1: abort during the reads and while queued.
  task part_abort();
    bnf_desc d;
    bnf_desc e;
    bnf_tlm_pred p;
    bit found;
    bit ok;
    int mark;
    int nrd;
    int erow;
    set_entry(die[1], grp[1], 1'b1, 2);
    // (a) aborted during its reads
    mark = env.dies[die[1]].read_cmd_t.size();
    d = new_sweep(die[1], row[1], 0, 1'b1);
    submit_expect(d, ST_OK, "sweep to abort");
    wait_array_reads(die[1], mark, 1, 400_000, ok);
    if (!ok) return;
    p = pend_of(d);
    env.fw.abort_cmd(d.cid, found);
    if (!found) begin
      fail($sformatf("abort of %s during its reads: not found", d.sprint()));
      return;
    end
    if (p == null) begin
      fail($sformatf("abort of %s: no longer outstanding", d.sprint()));
      return;
    end
    env.model.rl.expect_aborted(p);
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    if (failed()) return;
    check_sweep_ones();
    check_sweep(d);
    nrd = row_reads_since(die[1], mark, row[1]);
    if (nrd >= env.model.rl.sw[int'(d.cid)].n)
      fail($sformatf(
           "aborted sweep: %0d array reads of the row, expected fewer than %0d",
           nrd,
           env.model.rl.sw[int'(d.cid)].n
           ));
    check_entry("after the aborted sweep", die[1], grp[1]);
    $display("MEASURE %s sweep aborted during its reads: %0d of %0d array reads", name, nrd,
             env.model.rl.sw[int'(d.cid)].n);
    if (failed()) return;
    // (b) aborted while queued behind a long erase of its die (another block)
    env.dies[die[1]].t_bers = 60_000;
    erow = env.make_row(((grp[1] + 4) & 15) * 256 + 2 * env.rng.range(0, 127), 0);
    e = env.new_erase(RING_MAINT, die[1], erow);
    env.submit(e);
    begin
      int unsigned t;
      t = 0;
      while (env.dies[die[1]].state() != DS_ERASE && t < 400_000) begin
        env.wait_cycles(4);
        t += 4;
      end
      if (env.dies[die[1]].state() != DS_ERASE) begin
        fail("the erase never started");
        return;
      end
    end
    mark = env.dies[die[1]].read_cmd_t.size();
    d = new_sweep(die[1], row[1], 1, 1'b1);
    submit_expect(d, ST_OK, "queued sweep to abort");
    env.wait_cycles(2000);
    if (env.dies[die[1]].state() != DS_ERASE) begin
      fail("the erase ended before the abort of the queued sweep");
      return;
    end
    p = pend_of(d);
    env.fw.abort_cmd(d.cid, found);
    if (!found || p == null) begin
      fail($sformatf("abort of queued %s: found %0d", d.sprint(), found));
      return;
    end
    env.model.rl.expect_aborted(p);
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    env.dies[die[1]].t_bers = 3000;
    if (failed()) return;
    check_sweep_ones();
    check_sweep(d);
    nrd = row_reads_since(die[1], mark, row[1]);
    if (nrd != 0) fail($sformatf("sweep aborted while queued: %0d array reads of its row", nrd));
    check_entry("after the sweep aborted while queued", die[1], grp[1]);
    if (failed()) return;
    // (c) a sweep of the same codeword as (a) afterwards
    d = new_sweep(die[1], row[1], 0, 1'b1);
    submit_expect(d, ST_OK, "sweep after the aborts");
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    if (failed()) return;
    check_sweep_ones();
    check_sweep(d);
    check_entry("after the sweep that followed the aborts", die[1], grp[1]);
    $display("MEASURE %s sweep after the aborts: %s", name, env.model.rl.sprint(int'(d.cid)));
  endtask

  // Part 2: a sweep to an offline die.
  task part_offline();
    bnf_desc r;
    bnf_desc d;
    int unsigned b0;
    env.dies[die[2]].stuck_busy_n = env.fw.retry_max + 1;
    env.model.expect_read_timeouts(die[2], row[2], env.fw.retry_max + 1, 1'b0);
    r = env.new_read(RING_HOST_RD, die[2], row[2], 0, 1);
    env.submit(r);
    wait_all(plusarg_int("MAX_CYCLES", 3_000_000));
    if (failed()) return;
    if (env.cpl_of[int'(r.cid)].status() != ST_TIMEOUT) begin
      fail($sformatf(
           "the stuck read completed %02h, expected TIMEOUT", env.cpl_of[int'(r.cid)].status()));
      return;
    end
    set_entry(die[2], grp[2], 1'b1, 5);
    b0 = env.dies[die[2]].n_bus;
    d  = new_sweep(die[2], row[2], 0, 1'b1);
    submit_expect(d, ST_DIE_OFFLINE, "sweep to the offline die");
    wait_all(plusarg_int("MAX_CYCLES", 500_000));
    if (failed()) return;
    check_sweep_ones();
    check_sweep(d);
    if (env.dies[die[2]].n_bus != b0)
      fail($sformatf(
           "sweep to the offline die: %0d bus cycles on the die, expected none",
           env.dies[die[2]].n_bus - b0
           ));
    check_entry("after the sweep to the offline die", die[2], grp[2]);
    $display("MEASURE %s sweep to the offline die: status %02h, %0d bus cycles", name,
             env.cpl_of[int'(d.cid)].status(), env.dies[die[2]].n_bus - b0);
    if (failed()) return;
    r = env.new_desc(DOP_RESET, RING_MAINT, die[2]);
    run_one(r);
    if (failed()) return;
    d = new_sweep(die[2], row[2], 1, 1'b1);
    submit_expect(d, ST_OK, "sweep after the die reset");
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    if (failed()) return;
    check_sweep_ones();
    check_sweep(d);
    check_entry("after the sweep of the die back online", die[2], grp[2]);
  endtask

  // Part 3: a sweep while its die holds a suspended program.
  task part_suspend();
    bnf_desc pg;
    bnf_desc r;
    bnf_desc s;
    int dd;
    int prow;
    int srow;
    int mark;
    int nsusp0;
    int nres0;
    int npe0;
    realtime t0;
    realtime t_sw;
    realtime t_end;
    realtime t_res;
    bnf_die_state_e st_at_sub;
    int unsigned t;
    dd   = die[3];
    srow = env.make_row(grp[3] * 256 + 2 * env.rng.range(0, 127) + 1, env.rng.range(0, 255));
    program_page(dd, srow);
    if (failed()) return;
    prow = env.make_row(((grp[3] + 2) & 15) * 256 + 2 * env.rng.range(0, 127), 0);
    env.dies[dd].t_prog = 40_000;
    nsusp0 = env.dies[dd].susp_cmd_t.size();
    nres0 = env.dies[dd].resume_t.size();
    npe0 = env.dies[dd].pe_end_t.size();
    t0 = $realtime;
    pg = env.new_program(RING_HOST_WR, dd, prow);
    env.submit(pg);
    t = 0;
    while (env.dies[dd].state() != DS_PROGRAM && t < 400_000) begin
      env.wait_cycles(4);
      t += 4;
    end
    if (env.dies[dd].state() != DS_PROGRAM) begin
      fail("the long program never started");
      return;
    end
    submit_solo_read(dd, row[3], 0, 2);
    r = rd_cmds[rd_cmds.size()-1];
    t = 0;
    while (env.dies[dd].state() != DS_SUSPENDED && t < 400_000) begin
      env.wait_cycles(4);
      t += 4;
    end
    if (env.dies[dd].state() != DS_SUSPENDED) begin
      fail($sformatf(
           "the program was not suspended for the read (die state %s)", env.dies[dd].state().name()
           ));
      return;
    end
    mark = env.dies[dd].read_cmd_t.size();
    s = new_sweep(dd, srow, 0, 1'b1);
    submit_expect(s, ST_OK, "sweep while suspended");
    st_at_sub = env.dies[dd].state();
    wait_all(plusarg_int("MAX_CYCLES", 3_000_000));
    env.dies[dd].t_prog = 2500;
    if (failed()) return;
    if (st_at_sub != DS_SUSPENDED)
      fail($sformatf(
           "the sweep was submitted with the die in state %s, not suspended", st_at_sub.name()));
    check_sweep_ones();
    check_sweep(s);
    check_entry("after the sweep behind the suspended program", dd, grp[3]);
    // Order: suspend, resume, program end, then the sweep's first array read.
    t_sw = 0;
    for (int i = mark; i < env.dies[dd].read_cmd_t.size(); i++)
      if (env.dies[dd].read_cmd_row[i] == srow && t_sw == 0) t_sw = env.dies[dd].read_cmd_t[i];
    t_end = (env.dies[dd].pe_end_t.size() > npe0) ? env.dies[dd].pe_end_t[npe0] : 0;
    t_res = (env.dies[dd].resume_t.size() > nres0) ? env.dies[dd].resume_t[nres0] : 0;
    if (env.dies[dd].susp_cmd_t.size() - nsusp0 != 1)
      fail($sformatf(
           "%0d suspend commands to the die, expected 1", env.dies[dd].susp_cmd_t.size() - nsusp0));
    if (t_sw == 0 || t_end == 0 || t_res == 0 || !(t_res < t_end && t_end < t_sw))
      fail($sformatf(
           "order on the die: resume at %0.1f us, program end at %0.1f us, %s %0.1f us",
           t_res / 1000.0,
           t_end / 1000.0,
           "sweep's first array read at",
           t_sw / 1000.0
           ));
    $display("MEASURE %s sweep behind a suspended program: suspend %0.1f us, resume %0.1f us, %s",
             name, env.dies[dd].susp_cmd_t[nsusp0] / 1000.0, t_res / 1000.0,
             $sformatf("program end %0.1f us, first sweep read %0.1f us (from %0.1f us)",
                       t_end / 1000.0, t_sw / 1000.0, t0 / 1000.0));
  endtask

  // Part 4: reset under traffic with sweeps in flight.
  task part_reset();
    bnf_desc ds[ND];
    bnf_tlm_pred dropped[$];
    bit ok;
    int mark;
    int xrow;
    realtime t_rst;
    // a page of die 1 that no sweep reads, for the read beside the sweeps
    xrow = env.make_row(((grp[1] + 5) & 15) * 256 + 2 * env.rng.range(0, 127), 3);
    program_page(die[1], xrow);
    if (failed()) return;
    set_entry(die[0], grp[0], 1'b1, 6);
    set_entry(die[3], (grp[3] + 1) & 15, 1'b1, 1);
    mark = env.dies[die[0]].read_cmd_t.size();
    for (int i = 0; i < ND; i++) begin
      ds[i] = new_sweep(die[i], row[i], i & 1, 1'b1);
      submit_sweep(ds[i]);
    end
    submit_solo_read(die[1], xrow, 0, 2);
    begin
      bnf_desc pg;
      pg = env.new_program(RING_HOST_WR, die[2], env.make_row(((grp[2] + 3) & 15) * 256, 7));
      env.submit(pg);
    end
    wait_array_reads(die[0], mark, 2, 400_000, ok);
    if (!ok) return;
    env.wait_cycles(env.rng.range(200, 2000));
    t_rst = $realtime;
    env.reset(60);
    env.sb.drop_pending(dropped);
    foreach (dropped[i])
      if (dropped[i].d.opc == DOP_PROGRAM)
        env.model.mark_unknown(dropped[i].d.die, int'(dropped[i].d.row));
    env.fw.forget_state();
    env.model.forget_die_state();
    bnf_report::info(1, name, $sformatf("reset with %0d commands in flight", dropped.size()));
    if (dropped.size() == 0) fail("no command was in flight at the reset");
    init_env();
    if (failed()) return;
    start_rlt();
    for (int d = 0; d < NUM_DIES; d++) begin
      bnf_desc r;
      r = env.new_desc(DOP_RESET, RING_MAINT, d);
      env.submit(r);
    end
    wait_all(1_000_000);
    if (failed()) return;
    // Any completion of before the reset would have come by now (the scoreboard fails it).
    env.wait_cycles(20_000);
    if (failed()) return;
    foreach (ds[i]) begin
      realtime t;
      if (writes_to(ds[i].daddr, 32, t) != 0 && t >= t_rst)
        fail($sformatf(
             "sweep %s: result area written at %0.1f ns, after the reset at %0.1f ns",
             ds[i].sprint(),
             t,
             t_rst
             ));
    end
    for (int i = 0; i < ND; i++) check_entry("after the reset", die[i], grp[i]);
    check_entry("after the reset", die[3], (grp[3] + 1) & 15);
    if (failed()) return;
    // New sweeps of the same groups, then a tracked read of each.
    for (int i = 0; i < ND; i++) begin
      ds[i] = new_sweep(die[i], row[i], i & 1, 1'b1);
      submit_expect(ds[i], ST_OK, "sweep after the reset");
    end
    wait_all(plusarg_int("MAX_CYCLES", 3_000_000));
    if (failed()) return;
    check_sweep_ones();
    for (int i = 0; i < ND; i++) begin
      check_sweep(ds[i]);
      check_entry("after the sweep that followed the reset", die[i], grp[i]);
    end
    if (failed()) return;
    begin
      bnf_desc q[$];
      for (int i = 0; i < ND; i++) begin
        submit_solo_read(die[i], row[i], 0, 2);
        q.push_back(rd_cmds[rd_cmds.size()-1]);
      end
      wait_all(plusarg_int("MAX_CYCLES", 3_000_000));
      if (failed()) return;
      check_ones(q);
    end
    $display("MEASURE %s reset with %0d commands in flight; %0d sweeps after it applied", name,
             dropped.size(), ND);
  endtask

  virtual task body();
    setup_sweep();
    env.fw.ncodes = NUM_CODES - 1;
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    start_rlt();
    for (int i = 0; i < ND; i++) begin
      die[i] = i;
      grp[i] = (env.rng.range(0, 3) * 4 + i) & 15;
      env.err.set_drift(die[i], grp[i], DRIFT[i] * env.err.step);
      row[i] = env.make_row(grp[i] * 256 + 2 * env.rng.range(0, 127), env.rng.range(0, 255));
      program_page(die[i], row[i]);
      if (failed()) return;
    end
    if (in_part(0)) part_invalid();
    if (failed()) return;
    if (in_part(1)) part_abort();
    if (failed()) return;
    if (in_part(2)) part_offline();
    if (failed()) return;
    if (in_part(3)) part_suspend();
    if (failed()) return;
    if (in_part(4)) part_reset();
    if (failed()) return;
    $display("MEASURE %s %0d sweeps checked, %0d result areas, %0d sweep array reads", name,
             n_sweeps_checked, n_res_checked, n_sweep_reads_checked);
  endtask

endclass
