// recovery_tiers: codewords corrected by each tier of the recovery ladder in turn.
//
// With the full-length ladder of bnf_test_rcv_base, one page per case, its read-offset optimum
// and cell noise chosen so that the reference model predicts: bit-flip (tier 0); hard min-sum
// after bit-flip fails (tier 1); each step k = 0 .. 7 of the retry ladder, with the page
// optimum at the offset of RETRY_SET[k], so that the first read and every earlier step fail
// both hard decoders (tier 2, k + 1 retry steps); soft decoding, where no offset set is clean
// enough for hard decoding and the three reads through the combiner table succeed (tier 3);
// and uncorrectable, beyond soft decoding (UNCORR). The reads run together across the dies.
// For every codeword the scoreboard checks its decoder runs (ok, iterations, flips), its
// re-read requests, its rc_cw report, the die's array reads with their read-offset feature
// bytes and set features, and the host data; the failed command's error-log record is checked
// at the end, and a second read of the tier-0 page after the ladder shows the die back at its
// default offset. Last, with a one-step ladder, a soft decode with the three reads in another
// order and the combiner table permuted to match.
class bnf_test_recovery_tiers extends bnf_test_rcv_base;

  function new(bnf_env env);
    super.new("recovery_tiers", env);
  endfunction

  virtual task body();
    page_err_t cand[$];
    int die[13];
    int row[13];
    string what[13];
    int n;
    setup_ladder();
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    // Cases: 0 bit-flip, 1 hard min-sum, 2 .. 9 ladder steps 0 .. 7, 10 soft, 11 uncorrectable
    for (int i = 0; i < 13; i++) begin
      die[i] = i % NUM_DIES;
      row[i] = env.make_row(16 + 2 * i + env.rng.range(0, 1), env.rng.range(0, 255));
      program_page(die[i], row[i]);
      if (failed()) return;
    end
    what[0] = "bit-flip";
    cand = '{'{0.30, 0}, '{0.28, 0}, '{0.25, 0}, '{0.31, 1}};
    void'(search_page(what[0], die[0], row[0], 0, cand, TIER_BF, 0, 1'b1, 1'b0));
    what[1] = "hard min-sum";
    cand = '{'{0.30, 3}, '{0.30, -3}, '{0.30, 2}, '{0.30, -2}, '{0.32, 2}, '{0.28, 3}};
    void'(search_page(what[1], die[1], row[1], 0, cand, TIER_MS_HARD, 0, 1'b1, 1'b0));
    for (int k = 0; k < 8; k++) begin
      what[2+k] = $sformatf("ladder step %0d", k);
      cand = '{
          '{0.35, OFFS[k]},
          '{0.30, OFFS[k]},
          '{0.33, OFFS[k]},
          '{0.37, OFFS[k]},
          '{0.28, OFFS[k]},
          '{0.39, OFFS[k]}
      };
      void'(search_page(what[2+k], die[2+k], row[2+k], 0, cand, TIER_RETRY, k + 1, 1'b1, 1'b0));
    end
    what[10] = "soft";
    cand = '{'{0.44, 0}, '{0.42, 0}, '{0.46, 0}, '{0.40, 0}, '{0.48, 0}, '{0.38, 0}};
    void'(search_page(what[10], die[10], row[10], 0, cand, TIER_SOFT, 8, 1'b1, 1'b0));
    what[11] = "uncorrectable";
    cand = '{'{0.60, 0}, '{0.70, 0}, '{0.80, 0}};
    void'(search_page(what[11], die[11], row[11], 0, cand, TIER_SOFT, 8, 1'b0, 1'b0));
    if (failed()) return;
    for (int i = 0; i < 12; i++) submit_read(die[i], row[i], 0, 1);
    wait_all(plusarg_int("MAX_CYCLES", 3_500_000));
    if (failed()) return;
    // After the ladder the dies read at their default offset again.
    submit_read(die[0], row[0], 0, 1);
    submit_read(die[1], row[1], 0, 1);
    wait_all(400_000);
    if (failed()) return;
    // Soft decoding with the reads in another order (lower, centre, higher: SOFT_SET 0, 15, 1)
    // and the combiner table permuted to match (the LDPC codec page, "Default settings"): with
    // the randomizer, these reads select the table entries that the first order never does. The
    // ladder is one step long here (RETRY_STEPS = 1: soft decoding right after step 0).
    soft_permuted();
    what[12] = "soft, permuted sets";
    cand = '{'{0.44, 0}, '{0.42, 0}, '{0.46, 0}, '{0.40, 0}, '{0.48, 0}, '{0.38, 0}};
    void'(search_page(what[12], die[12], row[12], 0, cand, TIER_SOFT, 1, 1'b1, 1'b0));
    if (failed()) return;
    submit_read(die[12], row[12], 0, 1);
    wait_all(800_000);
    if (failed()) return;
    check_log();
    check_counters();
    n = 15;
    check_counts(n);
    if (env.sb.n_sectors_checked < 11)
      fail($sformatf(
           "%0d sectors checked in host memory, expected 11 or more", env.sb.n_sectors_checked));
    for (int i = 0; i < 12; i++) measure(what[i], rd_cmds[i]);
    measure(what[12], rd_cmds[14]);
  endtask

  // SOFT_SET = {0, 15, 1}: slot 0 the lower reference, slot 1 the centre, slot 2 the higher;
  // entry t' = {b2', b1', b0'} takes the default entry of the same reads in the default order,
  // t = {higher, lower, centre} = {b2', b0', b1'}; RETRY_STEPS = 1. Written while no command
  // is outstanding.
  task soft_permuted();
    int dflt[8];
    dflt = env.fw.soft_llr;
    for (int t = 0; t < 8; t++) env.fw.soft_llr[t] = dflt[{t[2], t[0], t[1]}];
    env.fw.soft_set = '{0, 15, 1};
    env.fw.retry_steps = 1;
    env.fw.wr(R_SOFT_LLR, env.fw.v_soft_llr());
    env.fw.wr(R_RETRY_LADDER, env.fw.v_retry_ladder());
    env.model.sync_cfg();
  endtask

endclass
