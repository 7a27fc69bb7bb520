// busy_timeout_window: when a ready/busy time-out fires, against the class limit.
//
// Channel sequencer, "Busy wait, polling and time-outs": the busy timer counts ticks of the
// shared 1,024-cycle prescaler from the entry into the busy wait, and the time-out fires
// between limit * 1,024 and (limit + 1) * 1,024 core cycles after the busy wait started, at
// the limit of the operation's class (Registers, TO_READ_PROG and TO_ERASE_OTHER, in units of
// 1,024 core cycles). The die model's stuck-busy fault holds ready/busy low from an array
// operation's confirm command until a reset. Cases on one die, each with its own limit: reads
// at two limits, an erase, a program. Each time from the confirm command (30h, D0h, 10h) to the
// die reset (FFh) is printed as MEASURE busy_timeout_window; it must lie between
// limit * 1,024 core cycles (the busy wait starts after the confirm) and (limit + 1) * 1,024
// plus a slack for tWB, the SYNC's return and the reset's way to the bus. The read and the
// erase are retried and complete OK (the scoreboard checks the data and the erased block), the
// program completes with TIMEOUT. Every case runs; the violations are listed at the end.
class bnf_test_busy_timeout_window extends bnf_test_base;

  // tWB (20 PHY cycles), the SYNC's return through the PHY adapter and the die reset's bus
  // grant and FIFO crossing, in core cycles; the die records are polled every core cycle.
  localparam int Slack = 400;

  string bad[$];

  function new(bnf_env env);
    super.new("busy_timeout_window", env);
  endfunction

  task set_limits(int to_read, int to_prog, int to_erase);
    env.fw.to_read  = to_read;
    env.fw.to_prog  = to_prog;
    env.fw.to_erase = to_erase;
    env.fw.wr(R_TO_READ_PROG, {env.fw.to_prog[15:0], env.fw.to_read[15:0]});
    env.fw.wr(R_TO_ERASE_OTHER, {env.fw.to_other[15:0], env.fw.to_erase[15:0]});
  endtask

  // Submits d with the die stuck busy on its array operation and measures the time from the
  // operation's confirm (the die model sets its stuck flag there) to the die reset.
  task one_case(string what, int die, bnf_desc d, int limit);
    int rst0;
    int unsigned n;
    realtime t_cmd;
    realtime t_rst;
    real cyc;
    bit ok;
    rst0 = env.dies[die].n_resets;
    env.dies[die].stuck_busy_n = 1;
    env.submit(d);
    n = 0;
    while (!env.dies[die].stuck && n < 400_000) begin
      env.wait_cycles(1);
      n++;
    end
    if (!env.dies[die].stuck) begin
      fail($sformatf("%s: the operation never stuck busy", what));
      return;
    end
    t_cmd = $realtime;
    n = 0;
    while (int'(env.dies[die].n_resets) == rst0 && n < (limit + 4) * 1024) begin
      env.wait_cycles(1);
      n++;
    end
    if (int'(env.dies[die].n_resets) == rst0) begin
      fail($sformatf("%s: no die reset within %0d core cycles of the confirm", what, n));
      return;
    end
    t_rst = $realtime;
    cyc   = (t_rst - t_cmd) / CLK_PERIOD_NS;
    $display("MEASURE busy_timeout_window %s limit %0d core_cycles %0.0f target %0d to %0d", what,
             limit, cyc, limit * 1024, (limit + 1) * 1024 + Slack);
    if (cyc < limit * 1024 || cyc > (limit + 1) * 1024 + Slack)
      bad.push_back($sformatf("%s (limit %0d): %0.0f core cycles", what, limit, cyc));
    env.wait_cid(d.cid, 1_000_000, ok);
    if (!ok) fail($sformatf("%s: no completion of %s", what, d.sprint()));
  endtask

  virtual task body();
    int die;
    int row;
    bnf_desc d;
    string s;
    env.set_array_times(200, 1200, 500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.fw.to_read = 2;
    env.fw.to_prog = 6;
    env.fw.to_erase = 6;
    env.fw.to_other = 8;
    env.fw.retry_max = 2;
    init_env();
    if (failed()) return;
    die = 0;
    row = env.make_row(150, 2);
    run_one(env.new_program(RING_HOST_WR, die, row));
    run_one(env.new_program(RING_HOST_WR, die, env.make_row(152, 0)));
    if (failed()) return;
    // reads at the limits 2 and 5: stuck once, retried, OK
    set_limits(2, 6, 6);
    one_case("read", die, env.new_read(RING_HOST_RD, die, row, 0, 2), 2);
    if (failed()) return;
    set_limits(5, 6, 6);
    one_case("read", die, env.new_read(RING_HOST_RD, die, row, 2, 2), 5);
    if (failed()) return;
    // an erase at the limit 3: stuck once, retried, OK and erased
    set_limits(5, 6, 3);
    one_case("erase", die, env.new_erase(RING_MAINT, die, env.make_row(152, 0)), 3);
    if (failed()) return;
    // a program at the limit 4: TIMEOUT, never programmed
    set_limits(5, 4, 3);
    d = env.new_program(RING_HOST_WR, die, env.make_row(154, 0));
    env.model.expect_die_fail(die, ST_TIMEOUT);
    one_case("program", die, d, 4);
    if (failed()) return;
    env.model.img.delete(env.model.key(die, int'(d.row)));
    if (env.dies[die].is_programmed(int'(d.row)))
      fail("the program that timed out holds data on the die");
    if (bad.size() != 0) begin
      s = "";
      foreach (bad[i]) s = {s, (i == 0) ? "" : "; ", bad[i]};
      fail($sformatf("time-out outside limit * 1024 to (limit + 1) * 1024 core cycles: %s", s));
    end
  endtask

endclass
