// suspend_read: reads to dies under program and under erase.
//
// Two dies on different channels hold programmed pages in blocks 10 to 12. Rounds: (1) a
// program on die A and three reads of A (host and background rings) submitted while it runs;
// (2) an erase on die B and two reads of B; (3) a program on B and an erase on A at once,
// reads to both; (4) with SUSP_LIMIT at two reads, a program on A and four reads of A; the
// reads of one round go to different blocks. Per round: each busy die got exactly one suspend
// command and reached the suspended state once, the reads ran while it was suspended (in round
// 4 exactly two; the other two array reads come after the program's end, as a read that
// arrives after the resume waits for the operation's end), one resume, and the program or erase
// ended once and completed with success. (5) A read served while a program is suspended sticks
// busy: the time-out's die reset ends the suspended program, which completes once with TIMEOUT
// (Channel sequencer page, "Suspend and resume") and gets no resume; the read is retried and
// correct. (6) Three reads of one block during a program (each waits for the one before it,
// same-block order): all three served while suspended. Every read is checked by the scoreboard
// against the model, and the programmed pages read back correct at the end. The PHY protocol
// checker fails a second suspend of one operation and a program or erase started on a
// suspended die; the die model fails both too.
class bnf_test_suspend_read extends bnf_test_suspend_base;

  function new(bnf_env env);
    super.new("suspend_read", env);
  endfunction

  // Checks die after a round that started at t0 with a program or erase that was suspended
  // for n_rd reads (reads0: the die's count of reads while suspended at t0).
  function void check_round(string what, int die, realtime t0, int reads0, int n_rd);
    if (susp_cmds(die, t0, $realtime) != 1)
      fail($sformatf(
           "%s: %0d suspend commands to die %0d, expected 1",
           what,
           susp_cmds(
               die, t0, $realtime
           ),
           die
           ));
    if (helds_after(die, t0) != 1)
      fail($sformatf("%s: die %0d suspended %0d times, expected 1", what, die, helds_after(die, t0)
           ));
    if (resumes_after(die, t0) != 1)
      fail($sformatf("%s: %0d resumes of die %0d, expected 1", what, resumes_after(die, t0), die));
    if (int'(env.dies[die].n_susp_reads) - reads0 != n_rd)
      fail($sformatf(
           "%s: %0d reads of die %0d while suspended, expected %0d",
           what,
           int'(env.dies[die].n_susp_reads) - reads0,
           die,
           n_rd
           ));
    if (pe_ends(die, t0, $realtime) != 1)
      fail($sformatf(
           "%s: %0d program or erase ends on die %0d, expected 1",
           what,
           pe_ends(
               die, t0, $realtime
           ),
           die
           ));
  endfunction

  task wait_list(bnf_desc l[$], string what);
    bit ok;
    foreach (l[i]) begin
      env.wait_cid(l[i].cid, 2_000_000, ok);
      if (!ok) begin
        fail($sformatf("%s: no completion of %s", what, l[i].sprint()));
        return;
      end
    end
  endtask

  virtual task body();
    int da;
    int db;
    bnf_desc l[$];
    bnf_desc pe;
    bnf_desc pe2;
    bit ok;
    realtime t0;
    int ra;
    int rb;
    env.set_array_times(500, 1500, 2000);
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = 4;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    // The rounds count the die's array read commands, one per read: multi-plane pairing (two
    // reads in one command) and cache-read chaining are off here (SCHED_CTRL); the multi-plane
    // and cache-read tests cover them, with a chain broken by a suspend.
    env.fw.mp_en = 1'b0;
    env.fw.cache_en = 1'b0;
    init_env();
    if (failed()) return;
    start_mon();
    da = 0;
    db = NUM_DIES - 1;
    // pages to read: block 10, pages 0 and 1, on both dies
    for (int k = 0; k < 2; k++) begin
      int d;
      d = (k == 0) ? da : db;
      for (int b = 10; b < 13; b++)
      for (int pg = 0; pg < 2; pg++)
      l.push_back(env.new_program(RING_HOST_WR, d, env.make_row(b, pg)));
    end
    foreach (l[i]) env.submit(l[i]);
    wait_all(2_000_000);
    if (failed()) return;
    l.delete();
    env.set_array_times(500, 12_000, 15_000);
    // (1) program on A, three reads of A
    t0 = $realtime;
    ra = env.dies[da].n_susp_reads;
    start_pe(1'b0, da, env.make_row(20, 0), pe, ok);
    if (!ok) return;
    env.wait_cycles(500);
    l.push_back(env.new_read(RING_HOST_RD, da, env.make_row(10, 0), 0, 2));
    l.push_back(env.new_read(RING_BG, da, env.make_row(11, 1), 2, 2));
    l.push_back(env.new_read(RING_HOST_RD, da, env.make_row(12, 0), 4, 4));
    foreach (l[i]) env.submit(l[i]);
    l.push_back(pe);
    wait_list(l, "round 1");
    if (failed()) return;
    check_round("round 1 (program)", da, t0, ra, 3);
    l.delete();
    // (2) erase on B, two reads of B
    env.wait_cycles(500);
    t0 = $realtime;
    rb = env.dies[db].n_susp_reads;
    start_pe(1'b1, db, env.make_row(30, 0), pe, ok);
    if (!ok) return;
    env.wait_cycles(500);
    l.push_back(env.new_read(RING_HOST_RD, db, env.make_row(10, 1), 0, 2));
    l.push_back(env.new_read(RING_BG, db, env.make_row(11, 0), 6, 2));
    foreach (l[i]) env.submit(l[i]);
    l.push_back(pe);
    wait_list(l, "round 2");
    if (failed()) return;
    check_round("round 2 (erase)", db, t0, rb, 2);
    l.delete();
    // (3) program on B and erase on A at once, reads to both
    env.wait_cycles(500);
    t0 = $realtime;
    ra = env.dies[da].n_susp_reads;
    rb = env.dies[db].n_susp_reads;
    start_pe(1'b0, db, env.make_row(20, 0), pe, ok);
    if (!ok) return;
    start_pe(1'b1, da, env.make_row(40, 0), pe2, ok);
    if (!ok) return;
    env.wait_cycles(500);
    l.push_back(env.new_read(RING_HOST_RD, da, env.make_row(12, 1), 0, 4));
    l.push_back(env.new_read(RING_HOST_RD, db, env.make_row(10, 0), 2, 2));
    l.push_back(env.new_read(RING_BG, db, env.make_row(12, 1), 4, 2));
    foreach (l[i]) env.submit(l[i]);
    l.push_back(pe);
    l.push_back(pe2);
    wait_list(l, "round 3");
    if (failed()) return;
    check_round("round 3 (erase on A)", da, t0, ra, 1);
    check_round("round 3 (program on B)", db, t0, rb, 2);
    l.delete();
    // (4) two reads per suspend: the other two reads wait for the program's end
    set_susp_limit(2, 1024);
    env.wait_cycles(500);
    t0 = $realtime;
    ra = env.dies[da].n_susp_reads;
    start_pe(1'b0, da, env.make_row(20, 1), pe, ok);
    if (!ok) return;
    env.wait_cycles(500);
    for (int k = 0; k < 4; k++)
      l.push_back(env.new_read(RING_HOST_RD, da, env.make_row(10 + k % 3, k / 3), 2 * k, 2));
    foreach (l[i]) env.submit(l[i]);
    l.push_back(pe);
    wait_list(l, "round 4");
    if (failed()) return;
    check_round("round 4 (limit of two reads)", da, t0, ra, 2);
    begin
      realtime t_end;
      int after;
      t_end = 0;
      foreach (env.dies[da].pe_end_t[i])
      if (env.dies[da].pe_end_t[i] > t0) t_end = env.dies[da].pe_end_t[i];
      after = 0;
      foreach (env.dies[da].read_cmd_t[i]) if (env.dies[da].read_cmd_t[i] > t_end) after++;
      if (after != 2)
        fail($sformatf(
             "round 4: %0d array reads of die %0d after the program's end, expected 2", after, da));
    end
    l.delete();
    set_susp_limit(8, 1024);
    // (5) a read served while suspended times out: the die reset ends the suspended program,
    // which completes with TIMEOUT and gets no resume; the read is retried and correct
    begin
      int rst0;
      int srst0;
      env.fw.wr(R_TO_READ_PROG, {env.fw.to_prog[15:0], 16'd3});
      env.wait_cycles(500);
      t0 = $realtime;
      rst0 = env.dies[db].n_resets;
      srst0 = env.dies[db].n_susp_reset;
      env.model.expect_die_fail(db, ST_TIMEOUT);
      start_pe(1'b0, db, env.make_row(20, 2), pe, ok);
      if (!ok) return;
      env.wait_cycles(500);
      env.dies[db].stuck_busy_n = 1;
      l.push_back(env.new_read(RING_HOST_RD, db, env.make_row(10, 0), 0, 2));
      env.submit(l[0]);
      l.push_back(pe);
      wait_list(l, "round 5");
      if (failed()) return;
      env.model.img.delete(env.model.key(db, int'(pe.row)));
      if (susp_cmds(db, t0, $realtime) != 1 || helds_after(db, t0) != 1)
        fail($sformatf(
             "round 5: %0d suspends, %0d suspended states, expected 1 and 1",
             susp_cmds(
                 db, t0, $realtime
             ),
             helds_after(
                 db, t0
             )
             ));
      if (env.dies[db].n_resets - rst0 != 1 || env.dies[db].n_susp_reset - srst0 != 1)
        fail($sformatf(
             "round 5: %0d die resets (%0d while suspended), expected 1",
             env.dies[db].n_resets - rst0,
             env.dies[db].n_susp_reset - srst0
             ));
      if (resumes_after(db, t0) != 0)
        fail($sformatf("round 5: %0d resumes after the die reset", resumes_after(db, t0)));
      if (env.dies[db].is_programmed(int'(pe.row)))
        fail("round 5: the program lost by the die reset holds data on the die");
      env.fw.wr(R_TO_READ_PROG, {env.fw.to_prog[15:0], env.fw.to_read[15:0]});
      l.delete();
    end
    // (6) three reads of one block: each waits for the one before it (same-block order), and
    // all are served while the program is suspended (the die serves its queued reads)
    env.wait_cycles(500);
    t0 = $realtime;
    ra = env.dies[da].n_susp_reads;
    start_pe(1'b0, da, env.make_row(20, 3), pe, ok);
    if (!ok) return;
    env.wait_cycles(500);
    l.push_back(env.new_read(RING_HOST_RD, da, env.make_row(10, 0), 0, 2));
    l.push_back(env.new_read(RING_HOST_RD, da, env.make_row(10, 1), 2, 2));
    l.push_back(env.new_read(RING_HOST_RD, da, env.make_row(10, 0), 4, 2));
    foreach (l[i]) env.submit(l[i]);
    l.push_back(pe);
    wait_list(l, "round 6");
    if (failed()) return;
    check_round("round 6 (reads of one block)", da, t0, ra, 3);
    l.delete();
    // the programmed pages read back correct
    env.set_array_times(500, 1500, 2000);
    l.push_back(env.new_read(RING_HOST_RD, da, env.make_row(20, 0), 0, 8));
    l.push_back(env.new_read(RING_HOST_RD, da, env.make_row(20, 1), 0, 8));
    l.push_back(env.new_read(RING_HOST_RD, da, env.make_row(20, 3), 0, 8));
    l.push_back(env.new_read(RING_HOST_RD, db, env.make_row(20, 0), 0, 8));
    foreach (l[i]) env.submit(l[i]);
    wait_all(2_000_000);
  endtask

endclass
