// mp_read_giveback: a multi-plane read that gives its die back, and the re-read that follows it.
//
// Die scheduler, "Reads in recovery" (R8, requeue) and Channel sequencer, "Arbitration and
// interleaving" (slot reservation, give-back: the read ends without data-out, its page is lost
// to the next command) with "Multi-plane commands". With the recovery ladder of
// bnf_test_rcv_base (iteration limits 4; CW_N codewords per page; pairing on, cache reads and
// suspend off), one host read of a whole page on each of the first N_FILL dies, every codeword
// placed (reference model) so that bit-flip and hard min-sum decoding fail at the default offset
// and ladder step 1 corrects it: their codewords take every buffer slot and wait in recovery for
// re-reads of their dies. While die 0 reads its page, two background reads of one page, on
// both planes of die 0, are submitted: they pair into one multi-plane read (00h..32h,
// 00h..30h), find no slots while the re-read of die 0 waits, and give the die back; the die's
// next command is the re-read's read-offset set-features, with no 06h-E0h data-out in between.
// The pair is requeued and reads its pages again after the re-reads. Every command must
// complete within MAX_CYCLES with its data and decode history (scoreboard, per codeword) and
// the PHY checker must pass the sequence. The test fails when the case was not built: no
// multi-plane read of the pair's page or no repeated array read of it. It runs at boot-2ch
// only (top.mk): at enterprise-8ch the decoders fail die 0's codewords while its page is still
// on the bus, so die 0's re-read runs before the pair, which then finds slots.
class bnf_test_mp_read_giveback extends bnf_test_rcv_base;

  localparam int CW_N = 4;
  // Dies whose first reads take every slot: 4 at boot-2ch (16 slots), 32 at enterprise-8ch.
  localparam int N_FILL = BUF_SLOTS / CW_N;

  function new(bnf_env env);
    super.new("mp_read_giveback", env);
  endfunction

  // Tries the candidate settings of (die, row) until the model predicts tier tier with retry
  // steps retry for every codeword of the page.
  function bit search_all(string what, int die, int row, const ref page_err_t cand[$],
                          input int tier, input int retry);
    foreach (cand[i]) begin
      bit all_ok;
      env.err.set_sigma(die, row, cand[i].sigma);
      env.err.set_optimum(die, row, cand[i].opt);
      all_ok = 1'b1;
      for (int cw = 0; cw < CW_N && all_ok; cw++)
      if (!outcome_is(env.model.probe_cw(die, row, cw, 0), tier, retry, 1'b1, 1'b0)) all_ok = 1'b0;
      if (all_ok) return 1'b1;
    end
    fail($sformatf(
         "%s: no candidate setting gives tier %0d retry %0d for every codeword", what, tier, retry
         ));
    return 1'b0;
  endfunction

  virtual task body();
    page_err_t cand[$];
    int err_row[N_FILL];
    int bg_row[2];
    int pg;
    int n_mp0;
    int n_rd0;
    int n_bg[2];
    int n_bg_mp;
    int unsigned n;
    if (N_FILL > NUM_DIES || 2 * CW_N > 8) begin
      fail("the configuration does not fit the case");
      return;
    end
    setup_ladder();
    env.fw.cw_per_page = CW_N;
    env.fw.bf_max_iter = plusarg_int("BF_MAX_ITER", 4);
    env.fw.ms_max_iter = plusarg_int("MS_MAX_ITER", 4);
    env.fw.mp_en = 1'b1;
    env.fw.cache_en = 1'b0;
    env.fw.susp_en = 1'b0;
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    // The pages: one per die to fill the pool, and the pair's pages on die 0 (blocks 120, 121).
    pg = env.rng.range(0, 255);
    for (int i = 0; i < N_FILL; i++) begin
      int d;
      d = die_striped(i);
      err_row[i] = env.make_row(16 + 2 * i, env.rng.range(0, 255));
      env.submit(env.new_program(RING_HOST_WR, d, err_row[i]));
    end
    for (int pl = 0; pl < 2; pl++) begin
      bg_row[pl] = env.make_row(120 + pl, pg);
      env.submit(env.new_program(RING_HOST_WR, 0, bg_row[pl]));
    end
    wait_all(plusarg_int("MAX_CYCLES", 2_500_000));
    if (failed()) return;
    for (int i = 0; i < N_FILL; i++) begin
      cand = '{
          '{0.35, OFFS[0]},
          '{0.30, OFFS[0]},
          '{0.33, OFFS[0]},
          '{0.37, OFFS[0]},
          '{0.28, OFFS[0]},
          '{0.39, OFFS[0]}
      };
      void'(search_all(
          $sformatf(
              "retry page of die %0d", die_striped(i)
          ),
          die_striped(
              i
          ),
          err_row[i],
          cand,
          TIER_RETRY,
          1
      ));
    end
    for (int pl = 0; pl < 2; pl++) begin
      cand = '{'{0.30, 0}, '{0.28, 0}, '{0.25, 0}, '{0.20, 0}};
      void'(search_all($sformatf("pair page of plane %0d", pl), 0, bg_row[pl], cand, TIER_BF, 0));
    end
    if (failed()) return;
    // The pair's reads repeat their array read once per give-back.
    env.sb.max_first_repeats = 1000;
    n_mp0 = env.dies[0].n_mp_read;
    n_rd0 = env.dies[0].plane_rd_row.size();
    for (int i = 0; i < N_FILL; i++) submit_read(die_striped(i), err_row[i], 0, CW_N);
    n = 0;
    while (env.dies[0].rdy() && n < 200_000) begin
      env.wait_cycles(4);
      n += 4;
    end
    if (n >= 200_000) begin
      fail("die 0 never started its read");
      return;
    end
    for (int pl = 0; pl < 2; pl++) begin
      bnf_desc r;
      r = env.new_read(RING_BG, 0, bg_row[pl], 0, CW_N);
      env.submit(r);
      rd_cmds.push_back(r);
    end
    wait_all(plusarg_int("MAX_CYCLES", 2_500_000));
    if (failed()) return;
    n_bg = '{0, 0};
    n_bg_mp = 0;
    for (int i = n_rd0; i < env.dies[0].plane_rd_row.size(); i++) begin
      for (int pl = 0; pl < 2; pl++) begin
        if (env.dies[0].plane_rd_row[i] == bg_row[pl]) begin
          n_bg[pl]++;
          if (env.dies[0].plane_rd_mp[i]) n_bg_mp++;
        end
      end
    end
    $display("MEASURE %s pair pages read %0d and %0d times, %0d plane reads multi-plane, %0d %s",
             name, n_bg[0], n_bg[1], n_bg_mp, env.sb.n_first_repeats, "repeated first reads");
    if (env.dies[0].n_mp_read == n_mp0 || n_bg_mp < 2)
      fail("the pair did not leave as a multi-plane read (the case was not built)");
    if (n_bg[0] < 2 || n_bg[1] < 2)
      fail($sformatf(
           "the pair's pages were read %0d and %0d times: it never gave its die back %s",
           n_bg[0],
           n_bg[1],
           "(the case was not built)"
           ));
    check_counts(CW_N * (N_FILL + 2));
    if (env.sb.n_sectors_checked < CW_N * (N_FILL + 2))
      fail($sformatf(
           "%0d sectors checked in host memory, expected %0d",
           env.sb.n_sectors_checked,
           CW_N * (N_FILL + 2)
           ));
    foreach (rd_cmds[i]) measure($sformatf("read %0d", i), rd_cmds[i]);
  endtask

endclass
