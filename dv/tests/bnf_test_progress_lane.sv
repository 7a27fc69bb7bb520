// progress_lane: a first read that does not fit never holds back the re-reads of its channel.
//
// Buffer manager, "Progress reserve and freedom from deadlock"; Channel sequencer, "Arbitration
// and interleaving" (slot reservation). With the recovery ladder of bnf_test_rcv_base (decoder
// iteration limits 4), N_ERR pages of CW_N codewords of die 1 are placed (reference model) so
// that every codeword fails bit-flip and hard min-sum decoding at the default offset and is
// corrected by the retry ladder (page optimum at the offset of ladder step RETRY_STEP): every
// codeword waits in recovery, in its slot, for re-reads of die 1. Their reads, queued behind a
// clean lead read of die 1 so that they go as one cache-read chain, take CW_N * N_ERR slots,
// which leaves fewer than CW_N + PROG_MAX free (PROG_MAX = 3). A clean read
// of CW_N codewords of die 0, on the same channel, is then submitted: it is not a progress
// request and does not fit until contexts end, and contexts end only through re-reads of die 1,
// which are progress requests of the same channel. Every command must complete, with its data
// and its codewords' decode history checked by the scoreboard, within MAX_CYCLES; a channel
// whose first read held its re-reads back would stop here for ever. The test fails if the case
// was not built (the free count when the die 0 read is submitted, the predicted outcomes).
// +FIRST_DIE=1 puts the first read on die 1 itself (the test progress_same_die), submitted
// right behind the pages' reads so that it is their chain's last read and meets the full pool:
// the die is then busy with the first read while it waits for slots, and the re-reads of die 1
// wait in the die scheduler; the first read must give its die back (Die scheduler, "Reads in
// recovery", requeue).
class bnf_test_progress_lane extends bnf_test_rcv_base;

  localparam int PROG_MAX = 3;
  // Codewords per page: two at boot-2ch (16 slots), eight at enterprise-8ch (128 slots).
  localparam int CW_N = (BUF_SLOTS >= 64) ? 8 : 2;
  // Pages of die 1: as many as leave fewer than CW_N + PROG_MAX slots free, within the tags.
  localparam int N_FIT = (BUF_SLOTS - PROG_MAX - 1) / CW_N;
  localparam int N_ERR = (N_FIT < NUM_TAGS - 2) ? N_FIT : NUM_TAGS - 2;
  localparam int RETRY_STEP = 1;

  // The die of the first read when +FIRST_DIE is not given.
  int first_die_default;

  function new(bnf_env env, string name = "progress_lane", int first_die = 0);
    super.new(name, env);
    first_die_default = first_die;
  endfunction

  // Tries the candidate settings of (die, row) until the model predicts tier tier (with retry
  // steps retry, -1: any) and a correct decode for every codeword of the page.
  function bit search_both(string what, int die, int row, const ref page_err_t cand[$],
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
                         "%s: die %0d row %05h cw %0d sigma %0.3f optimum %0d -> %s",
                         what,
                         die,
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
    int err_row[$];
    int clean_row;
    int lead_row;
    int first_die;
    int n_free;
    int unsigned t0;
    int unsigned n;
    bnf_desc first;
    bit ok;
    setup_ladder();
    env.fw.cw_per_page = CW_N;
    // Short decoder runs (iteration limits 4, +BF_MAX_ITER, +MS_MAX_ITER): the case needs the
    // codewords to wait for re-reads, not long decodes, and the model is given the same limits.
    env.fw.bf_max_iter = plusarg_int("BF_MAX_ITER", 4);
    env.fw.ms_max_iter = plusarg_int("MS_MAX_ITER", 4);
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    if (DIES_PER_CH < 2) begin
      fail("the case needs two dies on a channel");
      return;
    end
    first_die = plusarg_int("FIRST_DIE", first_die_default);
    if (first_die != 0 && first_die != 1) begin
      fail($sformatf("FIRST_DIE %0d: the first read goes to die 0 or die 1", first_die));
      return;
    end
    // Pages: N_ERR on die 1 that need RETRY_STEP + 1 re-reads, one clean page on die 0 (the
    // first read), one clean page on die 1 (the lead read), each in a block of its own; the
    // programs are submitted together and the reads start once all have completed.
    for (int i = 0; i < N_ERR; i++) begin
      err_row.push_back(env.make_row(16 + 2 * i, env.rng.range(0, 255)));
      env.submit(env.new_program(RING_HOST_WR, 1, err_row[i]));
    end
    clean_row = env.make_row(40, env.rng.range(0, 255));
    env.submit(env.new_program(RING_HOST_WR, first_die, clean_row));
    lead_row = env.make_row(60, env.rng.range(0, 255));
    env.submit(env.new_program(RING_HOST_WR, 1, lead_row));
    wait_all(plusarg_int("MAX_CYCLES", 2_500_000));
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
      void'(search_both($sformatf("retry page %0d", i), 1, err_row[i], cand, TIER_RETRY, -1));
    end
    cand = '{'{0.30, 0}, '{0.28, 0}, '{0.25, 0}, '{0.20, 0}};
    void'(search_both("clean page", first_die, clean_row, cand, TIER_BF, 0));
    void'(search_both("lead page", 1, lead_row, cand, TIER_BF, 0));
    if (failed()) return;
    // The reads of die 1 fill the pool with codewords that wait for re-reads. The re-reads that
    // the ladder queues go to the front of die 1's host-read queue (Die scheduler, "Reads in
    // recovery", R8) and before its first reads, except while a cache-read chain is open, which
    // passes them while none of them is aged (Die scheduler, C2 and C4). So the clean lead read
    // keeps die 1 busy while the pages' reads are queued, which then go as one chain; at the
    // reset age limit (131,072 core cycles) that chain would end after about six of the pages
    // of enterprise-8ch (some 23,000 core cycles of data-out each), the re-reads would go next
    // and free slots, and the pool would never be full. So the age limit is at its largest
    // until the pool is full, and back at its reset value before the first read.
    env.fw.wr(R_AGE_LIMIT, 32'h0000_FFFF);
    submit_read(1, lead_row, 0, CW_N);
    for (int i = 0; i < N_ERR; i++) submit_read(1, err_row[i], 0, CW_N);
    // A first read of die 1 goes right behind the pages' reads: it is the chain's last read
    // (the successor named for the last page, taken whatever has aged, C4), so its array read
    // follows the last page's and meets the full pool, while the re-reads of die 1 wait behind
    // the chain. Submitted after the pool is full, it would be queued behind those re-reads,
    // which go first (R8), and would get the die only once they had freed slots.
    if (first_die == 1) begin
      submit_read(first_die, clean_row, 0, CW_N);
      first = rd_cmds[rd_cmds.size()-1];
      t0 = env.ctl_vif.cycle;
    end
    n = 0;
    n_free = BUF_SLOTS;
    while (n_free > BUF_SLOTS - CW_N * N_ERR && n < 1_000_000) begin
      env.wait_cycles(64);
      n += 64;
      env.fw.pool_free(n_free);
    end
    env.fw.wr(R_AGE_LIMIT, 32'd2048);
    bnf_report::info(
        1, name, $sformatf(
        "%0d slots free after the reads of die 1 took theirs (%0d core cycles)", n_free, n));
    foreach (env.dies[1].read_log[i]) begin
      bnf_report::info(2, name, $sformatf(
                       "die 1 array read %0d: row %05h offset %0d at PHY cycle %0d",
                       i,
                       env.dies[1].read_log[i].row,
                       env.dies[1].read_log[i].offset,
                       env.dies[1].read_log[i].cycle
                       ));
    end
    if (n_free >= CW_N + PROG_MAX) begin
      fail($sformatf(
           "%0d slots free: a %0d-slot first read would fit, the case is not built", n_free, CW_N));
      return;
    end
    // The first read of die 0 on the same channel, which does not fit.
    if (first_die == 0) begin
      submit_read(first_die, clean_row, 0, CW_N);
      first = rd_cmds[rd_cmds.size()-1];
      t0 = env.ctl_vif.cycle;
    end
    env.wait_cid(first.cid, plusarg_int("MAX_CYCLES", 2_500_000), ok);
    if (!ok) begin
      fail($sformatf("first read %s without completion: the channel waits for ever", first.sprint()
           ));
      return;
    end
    $display("MEASURE %s first read of die %0d completed %0d core cycles after submission", name,
             first_die, env.ctl_vif.cycle - t0);
    // Array reads of the first read's page (the die model's log): one on die 0, whose die has
    // no re-read to give way to; at least two on die 1, where it must have given its die back
    // and repeated its array read after the re-reads.
    n = 0;
    foreach (env.dies[first_die].read_log[i]) begin
      if (env.dies[first_die].read_log[i].row == clean_row) n++;
    end
    $display("MEASURE %s first read array reads %0d", name, n);
    if (first_die == 0 && n != 1)
      fail($sformatf("first read of die 0: %0d array reads of its page, expected 1", n));
    if (first_die == 1 && n < 2)
      fail($sformatf(
           "first read of die 1: %0d array reads of its page, so it never gave its %s",
           n,
           "die back (the case was not built)"
           ));
    wait_all(plusarg_int("MAX_CYCLES", 2_500_000));
    if (failed()) return;
    check_counters();
    check_counts(CW_N * (N_ERR + 2));
    if (env.sb.n_sectors_checked < CW_N * (N_ERR + 2))
      fail($sformatf(
           "%0d sectors checked in host memory, expected %0d",
           env.sb.n_sectors_checked,
           CW_N * (N_ERR + 2)
           ));
    measure("lead page", rd_cmds[0]);
    for (int i = 0; i < N_ERR; i++) measure($sformatf("retry page %0d", i), rd_cmds[i+1]);
    measure($sformatf("first read of die %0d", first_die), first);
  endtask

endclass
