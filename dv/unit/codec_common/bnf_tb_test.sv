// Base of every codec unit test: failure bookkeeping, the cycle watchdog, the bound-checker
// error poll, and the single closing line TEST PASSED: <name> or TEST FAILED: <name>: <why>
// (a failing simulation exits non-zero). A derived test implements body(), calls progress()
// whenever the unit completes work, and calls fail() for every mismatch.
virtual class bnf_tb_test;
  string name;
  virtual bnf_tb_ctl_if ctl;
  int unsigned n_fail;
  string first_why;
  longint unsigned watchdog_cycles;  // cycles without progress before the test fails
  longint unsigned last_progress;
  int unsigned n_checks;  // comparisons made against the model

  function new(string name, virtual bnf_tb_ctl_if ctl);
    this.name = name;
    this.ctl = ctl;
    watchdog_cycles = 200000;
    if ($value$plusargs("watchdog=%d", watchdog_cycles)) begin
    end
  endfunction

  function void fail(string why);
    n_fail++;
    if (n_fail == 1) first_why = why;
    if (n_fail <= 10) $display("ERROR: %s: %s (cycle %0d)", name, why, ctl.cycle);
  endfunction

  function void progress();
    last_progress = ctl.cycle;
  endfunction

  // Compares one observed value with the model's; counts the check.
  function bit expect_eq(longint got, longint exp, string what);
    n_checks++;
    if (got != exp) begin
      fail($sformatf("%s: got %0d, model %0d", what, got, exp));
      return 0;
    end
    return 1;
  endfunction

  pure virtual task body();

  task watchdog();
    forever begin
      @(negedge ctl.clk);
      if (bnf_tb_error_count() != 0) begin
        fail("a bound checker assertion failed (see the %Error line above)");
        return;
      end
      if (n_fail != 0) return;
      if (ctl.cycle - last_progress > watchdog_cycles) begin
        fail($sformatf("watchdog: no progress for %0d cycles", watchdog_cycles));
        return;
      end
    end
  endtask

  task run();
    bnf_tb_error_limit(1000000);
    $display("INFO: %s: configuration %s", name, CFG_NAME);
    fork
      body();
      watchdog();
    join_any
    finish();
  endtask

  function void finish();
    if (n_fail == 0 && n_checks == 0) fail("the test compared nothing");
    if (n_fail == 0) begin
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %s", name, first_why);
      $fatal(1, "%0d failures", n_fail);
    end
  endfunction
endclass
