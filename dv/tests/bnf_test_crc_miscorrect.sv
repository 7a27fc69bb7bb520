// crc_miscorrect: codewords whose syndrome is zero, or that a decoder brings to zero syndrome,
// while their CRC-32 does not match: each must complete as UNCORR with the CRC-mismatch flag,
// never as good.
//
// The die model adds a valid non-zero codeword (random information bits encoded by the codec
// model) to the cells of codeword 0 of a page, so that the stored bits are the sum of two
// codewords, itself a codeword whose CRC-32 does not match. Cases, each on its own page, with
// the page's read-offset optimum and cell noise chosen so that the reference model predicts
// the tier where the wrong codeword is reached: a clean miscorrected codeword (zero syndrome
// at the first read, bit-flip with no iteration; read together with the page's intact
// codeword 1, which completes good: failed-codeword mask 01h); one with a few errors that
// bit-flip decoding corrects to the wrong codeword; one that only hard min-sum corrects; one
// that only step 2 of the retry ladder corrects; one that only soft decoding corrects. The
// scoreboard's per-codeword checks compare every decoder run, the report (tier, iterations,
// CRC flag) and the wrong data in host memory with the model; each command's error-log record
// must carry the CRC-mismatch bit.
class bnf_test_crc_miscorrect extends bnf_test_rcv_base;

  function new(bnf_env env);
    super.new("crc_miscorrect", env);
  endfunction

  virtual task body();
    page_err_t cand[$];
    int die[5];
    int row[5];
    string what[5];
    setup_ladder();
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    for (int i = 0; i < 5; i++) begin
      byte unsigned pat[];
      die[i] = (i + 1) % NUM_DIES;
      row[i] = env.make_row(64 + 2 * i + env.rng.range(0, 1), env.rng.range(0, 255));
      program_page(die[i], row[i]);
      if (failed()) return;
      env.model.make_codeword(0, env.rng.next32(), pat);
      env.err.add_xor(die[i], row[i], 0, pat);
    end
    what[0] = "clean, bit-flip";
    cand = '{'{0.20, 0}, '{0.18, 0}, '{0.15, 0}};
    void'(search_page(what[0], die[0], row[0], 0, cand, TIER_BF, 0, 1'b1, 1'b1));
    what[1] = "bit-flip";
    cand = '{'{0.30, 0}, '{0.31, 1}, '{0.30, 1}, '{0.31, -1}, '{0.28, 0}};
    void'(search_page(what[1], die[1], row[1], 0, cand, TIER_BF, 0, 1'b1, 1'b1));
    what[2] = "hard min-sum";
    cand = '{'{0.30, 3}, '{0.30, -3}, '{0.30, 2}, '{0.30, -2}, '{0.32, 2}, '{0.28, 3}};
    void'(search_page(what[2], die[2], row[2], 0, cand, TIER_MS_HARD, 0, 1'b1, 1'b1));
    what[3] = "ladder step 2";
    cand = '{'{0.35, OFFS[2]}, '{0.30, OFFS[2]}, '{0.33, OFFS[2]}, '{0.37, OFFS[2]}};
    void'(search_page(what[3], die[3], row[3], 0, cand, TIER_RETRY, 3, 1'b1, 1'b1));
    what[4] = "soft";
    cand = '{'{0.44, 0}, '{0.42, 0}, '{0.46, 0}, '{0.40, 0}, '{0.48, 0}, '{0.38, 0}};
    void'(search_page(what[4], die[4], row[4], 0, cand, TIER_SOFT, 8, 1'b1, 1'b1));
    if (failed()) return;
    submit_read(die[0], row[0], 0, 2);
    for (int i = 1; i < 5; i++) submit_read(die[i], row[i], 0, 1);
    wait_all(plusarg_int("MAX_CYCLES", 3_000_000));
    if (failed()) return;
    check_log();
    check_counters();
    check_counts(6);
    foreach (rd_cmds[i]) begin
      bnf_tlm_pred p;
      p = pred_of(rd_cmds[i]);
      if (p != null && (p.status != ST_UNCORR || !p.cw_crc[0]))
        fail($sformatf("%s: predicted %s, not UNCORR with the CRC flag", what[i], p.sprint()));
    end
    foreach (what[i]) measure(what[i], rd_cmds[i]);
  endtask

endclass
