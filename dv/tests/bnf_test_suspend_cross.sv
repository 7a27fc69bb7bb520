// suspend_cross: a suspend that crosses the program's or erase's own completion.
//
// The die model's knob susp_cross_at ends a program or erase that is being suspended that
// many PHY cycles after the suspend command, inside the suspend window (the suspend wait
// tSUSP, 400 PHY cycles, then the status read) or just after it (the status read then finds
// the die busy and is repeated). The knob is swept over the window, alternating programs and
// erases, on a die of channel 0; two more points submit the read when the operation has 100
// or 40 PHY cycles left, less than the die's suspend latency, so that it ends by itself (the
// suspend then finds it finished, or is not needed). Each point: a read
// of a programmed page of the same die is submitted while the operation runs. Expected (the
// Channel sequencer page, "Suspend and resume"): at most one suspend command, exactly one for
// the knob points; the die never reaches the suspended state and gets no resume; the
// operation ends once and completes once with success (the scoreboard matches every
// completion to exactly one command, so a lost or duplicated completion fails); the read is
// correct. Finally every page programmed across a crossing reads back correct.
// Parts (+PART): 0 points 0 to 4, 1 points 5 to 9, each with the read-back of its programs.
class bnf_test_suspend_cross extends bnf_test_suspend_base;

  function new(bnf_env env);
    super.new("suspend_cross", env);
  endfunction

  // One point: knob >= 0 sets susp_cross_at; knob < 0 submits the read when the operation
  // has -knob PHY cycles left.
  task one_point(int k, int knob, int die, bit is_erase, ref bnf_desc progs[$]);
    bnf_desc pe;
    bnf_desc r;
    bit ok;
    realtime t0;
    int row;
    int forced0;
    int nsusp;
    string what;
    string op;
    string how;
    op  = "program";
    how = "cross at";
    if (is_erase) op = "erase";
    if (knob < 0) how = "read with cycles left";
    what = $sformatf("point %0d (%s, %s %0d)", k, op, how, (knob >= 0) ? knob : -knob);
    row = is_erase ? env.make_row(60 + k, 0) : env.make_row(40, k);
    t0 = $realtime;
    forced0 = env.dies[die].n_cross_forced;
    start_pe(is_erase, die, row, pe, ok);
    if (!ok) return;
    if (!is_erase) progs.push_back(pe);
    if (knob >= 0) begin
      env.dies[die].susp_cross_at = knob;
      env.wait_cycles(500);
    end else begin
      int unsigned n;
      n = 0;
      while (env.dies[die].busy_left > -knob && n < 400_000) begin
        env.wait_cycles(2);
        n += 2;
      end
    end
    r = env.new_read(RING_HOST_RD, die, env.make_row(10, k % 2), 2 * (k % 4), 2);
    env.submit(r);
    env.wait_cid(r.cid, 1_000_000, ok);
    if (!ok) fail($sformatf("%s: no completion of the read", what));
    env.wait_cid(pe.cid, 1_000_000, ok);
    if (!ok) fail($sformatf("%s: no completion of the %s", what, op));
    env.dies[die].susp_cross_at = -1;
    if (failed()) return;
    nsusp = susp_cmds(die, t0, $realtime);
    if (knob >= 0 && nsusp != 1)
      fail($sformatf("%s: %0d suspend commands, expected 1", what, nsusp));
    if (knob < 0 && nsusp > 1) fail($sformatf("%s: %0d suspend commands, at most 1", what, nsusp));
    if (knob >= 0 && env.dies[die].n_cross_forced - forced0 != 1)
      fail($sformatf("%s: the suspend did not meet the running operation", what));
    if (helds_after(die, t0) != 0) fail($sformatf("%s: the die reached the suspended state", what));
    if (resumes_after(die, t0) != 0)
      fail($sformatf("%s: %0d resume commands after a crossing", what, resumes_after(die, t0)));
    if (pe_ends(die, t0, $realtime) != 1)
      fail($sformatf("%s: the operation ended %0d times", what, pe_ends(die, t0, $realtime)));
    bnf_report::info(1, name, $sformatf("%s: %0d suspend commands", what, nsusp));
  endtask

  virtual task body();
    int die;
    bnf_desc l[$];
    bnf_desc progs[$];
    int knobs[$];
    env.set_array_times(500, 1500, 2000);
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = 3;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    init_env();
    if (failed()) return;
    start_mon();
    die = (DIES_PER_CH > 1) ? 1 : 0;
    for (int pg = 0; pg < 2; pg++)
      l.push_back(env.new_program(RING_HOST_WR, die, env.make_row(10, pg)));
    foreach (l[i]) env.submit(l[i]);
    wait_all(1_000_000);
    if (failed()) return;
    l.delete();
    env.set_array_times(500, 10_000, 10_000);
    // knob points across the window (tSUSP 400, status read about 30 PHY cycles later), then
    // two natural crossings
    knobs = '{0, 60, 150, 250, 330, 399, 420, 700, -100, -40};
    foreach (knobs[k]) begin
      if (!in_part(k / 5)) continue;
      one_point(k, knobs[k], die, k % 2 == 1, progs);
      if (failed()) return;
      env.wait_cycles(200);
    end
    env.set_array_times(500, 1500, 2000);
    foreach (progs[i]) l.push_back(env.new_read(RING_HOST_RD, die, int'(progs[i].row), 0, 8));
    foreach (l[i]) env.submit(l[i]);
    wait_all(2_000_000);
  endtask

endclass
