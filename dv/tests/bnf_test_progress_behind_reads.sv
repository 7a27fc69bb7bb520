// progress_behind_reads: a first read that does not fit gives its die back when the re-reads it
// waits for are queued behind another first read.
//
// Requirements: host reads bounded, no hang; Die scheduler, "Reads in recovery", R8 (requeue);
// Buffer manager, "Progress reserve and freedom from deadlock". Built for boot-2ch (16 slots;
// registered for that configuration only): four codewords per page, suspend, pairing and
// chaining off, the recovery ladder of bnf_test_rcv_base with decoder iteration limits 4. On
// die 0, all on the host-read ring and submitted at once: three reads of four codewords whose
// pages the reference model predicts corrected at the first read-retry step (every codeword
// fails bit-flip and hard min-sum at the default offset), then two reads X and Y of four
// codewords of clean pages. The three reads' twelve codewords wait in recovery in their slots
// for re-reads of die 0, which the scheduler queues behind Y; X is on the die and, with four
// slots free, refused its reservation by the progress reserve. Every read must complete with
// its data and decode history checked by the scoreboard: a die that never moves ends in the
// testbench's cycle watchdog (+WATCHDOG in the make rule), which fails the test. The run also
// fails if the case was not built (the predicted outcomes, fewer than four slots free with X on
// the die while the three reads' codewords wait).
class bnf_test_progress_behind_reads extends bnf_test_rcv_base;

  localparam int CW_N = 4;
  localparam int N_ERR = 3;
  localparam int RETRY_STEP = 0;
  localparam int PROG_MAX = 3;

  function new(bnf_env env);
    super.new("progress_behind_reads", env);
  endfunction

  // Tries the candidate settings of (die, row) until the model predicts tier tier with retry
  // steps retry (-1: any) and a correct decode for every codeword of the page.
  function bit search_page_all(string what, int die, int row, const ref page_err_t cand[$],
                               input int tier, input int retry);
    foreach (cand[i]) begin
      bit all_ok;
      env.err.set_sigma(die, row, cand[i].sigma);
      env.err.set_optimum(die, row, cand[i].opt);
      all_ok = 1'b1;
      for (int cw = 0; cw < CW_N; cw++) begin
        bnf_tlm_pred p;
        p = env.model.probe_cw(die, row, cw, 0);
        bnf_report::info(1, name, $sformatf(
                         "%s: row %05h cw %0d sigma %0.3f optimum %0d -> %s",
                         what,
                         row,
                         cw,
                         cand[i].sigma,
                         cand[i].opt,
                         p.sprint()
                         ));
        if (!outcome_is(p, tier, retry, 1'b1, 1'b0)) all_ok = 1'b0;
      end
      if (all_ok) return 1'b1;
    end
    fail($sformatf(
         "%s: no candidate setting gives tier %0d retry %0d for every codeword", what, tier, retry
         ));
    return 1'b0;
  endfunction

  virtual task body();
    page_err_t cand[$];
    int rows[$];
    int die;
    int min_free;
    int n_free;
    if (BUF_SLOTS != 16) begin
      fail($sformatf("the case is built for boot-2ch's 16 buffer slots, not %0d", BUF_SLOTS));
      return;
    end
    setup_ladder();
    env.fw.cw_per_page = CW_N;
    env.fw.bf_max_iter = plusarg_int("BF_MAX_ITER", 4);
    env.fw.ms_max_iter = plusarg_int("MS_MAX_ITER", 4);
    env.fw.mp_en = 1'b0;
    env.fw.cache_en = 1'b0;
    env.fw.susp_en = 1'b0;
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    // the first read X may repeat its array read after giving its die back (R8)
    env.sb.max_first_repeats = 1000;
    init_env();
    if (failed()) return;
    die = 0;
    // pages: three that need one retry step, then X and Y, clean; a block each
    for (int i = 0; i < N_ERR + 2; i++) begin
      rows.push_back(env.make_row(16 + 2 * i, 3 + i));
      env.submit(env.new_program(RING_HOST_WR, die, rows[i]));
    end
    wait_all(2_000_000);
    if (failed()) return;
    for (int i = 0; i < N_ERR; i++) begin
      cand = '{
          '{0.35, OFFS[RETRY_STEP]},
          '{0.30, OFFS[RETRY_STEP]},
          '{0.33, OFFS[RETRY_STEP]},
          '{0.37, OFFS[RETRY_STEP]},
          '{0.28, OFFS[RETRY_STEP]},
          '{0.39, OFFS[RETRY_STEP]}
      };
      void'(search_page_all(
          $sformatf("retry page %0d", i), die, rows[i], cand, TIER_RETRY, RETRY_STEP + 1
      ));
    end
    for (int i = N_ERR; i < N_ERR + 2; i++) begin
      cand = '{'{0.30, 0}, '{0.28, 0}, '{0.25, 0}, '{0.20, 0}};
      void'(search_page_all(i == N_ERR ? "X" : "Y", die, rows[i], cand, TIER_BF, 0));
    end
    if (failed()) return;
    foreach (rows[i]) submit_read(die, rows[i], 0, CW_N);
    // No limit of the test's own: a hang ends in the cycle watchdog. The smallest free count
    // seen on the way shows whether X met the case (fewer than CW_N + PROG_MAX free).
    min_free = BUF_SLOTS;
    while (env.sb.pend.size() != 0) begin
      env.wait_cycles(256);
      env.fw.pool_free(n_free);
      if (n_free < min_free) begin
        min_free = n_free;
        bnf_report::info(1, name, $sformatf(
                         "%0d slots free at core cycle %0d, %0d reads open",
                         n_free,
                         env.ctl_vif.cycle,
                         env.sb.pend.size()
                         ));
      end
    end
    if (failed()) return;
    $display("MEASURE %s all %0d reads completed at core cycle %0d, fewest slots free %0d", name,
             rd_cmds.size(), env.ctl_vif.cycle, min_free);
    if (min_free >= CW_N + PROG_MAX)
      fail($sformatf(
           "at least %0d slots free throughout: X always fit, the case was not built", min_free));
    check_counters();
    if (env.sb.n_sectors_checked < CW_N * (N_ERR + 2))
      fail($sformatf(
           "%0d sectors checked in host memory, expected %0d",
           env.sb.n_sectors_checked,
           CW_N * (N_ERR + 2)
           ));
    foreach (rd_cmds[i]) measure($sformatf("read %0d", i), rd_cmds[i]);
  endtask

endclass
