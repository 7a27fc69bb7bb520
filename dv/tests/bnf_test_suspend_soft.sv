// suspend_soft: soft-read escalation on a die that holds a suspended erase.
//
// A page is programmed on a die; the die model's read errors are then set to the
// reliability pattern (bnf_nand_err, optimum at the default offset) with the cell noise
// chosen, from the reference model's own ladder, so that one codeword of the page fails
// bit-flip and hard min-sum at the default offset and at every retry offset set, and soft
// min-sum on the three soft reads corrects it. A long erase of another block of the die is
// started and a one-codeword read of the page is submitted while it runs, with SUSP_LIMIT at
// its maximum. Expected: one suspend, and every array read of the page (the first read, one
// re-read per retry step, the three soft reads) and the read-offset changes run while the
// erase is suspended; then one resume and the erase completes once with success. The read's
// status, decode summary (highest tier soft, retry steps) and data are checked against the
// model by the scoreboard.
class bnf_test_suspend_soft extends bnf_test_suspend_base;

  function new(bnf_env env);
    super.new("suspend_soft", env);
  endfunction

  // The lowest cell noise at which the model's ladder needs soft decoding and succeeds on
  // codeword cw of (die, row); 0 when none in the range searched.
  function real find_sigma(bnf_desc d);
    bnf_tlm_pred p;
    p = new(d);
    p.n_cw = 1;
    p.cw_status = new[1];
    p.cw_tier = new[1];
    p.cw_iter = new[1];
    p.cw_flips = new[1];
    p.cw_retry = new[1];
    p.cw_crc = new[1];
    p.exp_data = new[SECTOR_DATA_BYTES];
    p.exp_rec = new[META_REC_BYTES];
    for (int k = 0; k <= 40; k++) begin
      real s;
      s = 0.34 + 0.005 * k;
      env.err.sigma = s;
      env.model.predict_cw(d.die, int'(d.row), d.cw_start, d.code, p, 0);
      bnf_report::info(2, name, $sformatf(
                       "sigma %0.3f: tier %0d status %02h iterations %0d",
                       s,
                       p.cw_tier[0],
                       p.cw_status[0],
                       p.cw_iter[0]
                       ));
      if (p.cw_tier[0] == TIER_SOFT && p.cw_status[0] == ST_OK) return s;
    end
    return 0.0;
  endfunction

  virtual task body();
    int die;
    int row;
    bnf_desc p;
    bnf_desc er;
    bnf_desc r;
    bit ok;
    real sigma;
    realtime t0;
    int reads0;
    int feat0;
    int rd_idx0;
    int n_row;
    env.set_array_times(500, 1500, 2000);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    init_env();
    if (failed()) return;
    start_mon();
    die = (NUM_DIES > 6) ? 6 : NUM_DIES - 1;
    row = env.make_row(12, 3);
    p   = env.new_program(RING_HOST_WR, die, row);
    run_one(p);
    if (failed()) return;
    set_susp_limit(255, 16'hFFFF);
    env.err.mode = ERR_RELIAB;
    env.err.opt_default = 0;
    r = env.new_read(RING_HOST_RD, die, row, 5, 1);
    sigma = find_sigma(r);
    if (sigma == 0.0) begin
      fail("no cell noise found at which only soft decoding corrects the codeword");
      return;
    end
    env.err.sigma = sigma;
    bnf_report::info(1, name, $sformatf("cell noise %0.3f", sigma));
    // the erase, long enough to be running whatever the recovery takes before the suspend
    env.set_array_times(500, 1500, 40_000);
    t0 = $realtime;
    reads0 = env.dies[die].n_susp_reads;
    feat0 = env.dies[die].n_susp_feat;
    rd_idx0 = env.dies[die].susp_rd_row.size();
    start_pe(1'b1, die, env.make_row(50, 0), er, ok);
    if (!ok) return;
    env.wait_cycles(500);
    env.submit(r);
    env.wait_cid(r.cid, 3_000_000, ok);
    if (!ok) begin
      fail("no completion of the read");
      return;
    end
    env.wait_cid(er.cid, 3_000_000, ok);
    if (!ok) begin
      fail("no completion of the erase");
      return;
    end
    if (failed()) return;
    // the die's records
    n_row = check_ladder_suspended("", "erase", die, row, t0, rd_idx0, feat0);
    if (susp_cmds(die, t0, $realtime) != 1)
      fail($sformatf("%0d suspend commands, expected 1", susp_cmds(die, t0, $realtime)));
    if (helds_after(die, t0) != 1) fail("the erase was not suspended once");
    if (resumes_after(die, t0) != 1)
      fail($sformatf("%0d resumes, expected 1", resumes_after(die, t0)));
    if (int'(env.dies[die].n_susp_reads) - reads0 != n_row)
      fail($sformatf(
           "%0d of the %0d array reads ran while the erase was suspended",
           int'(env.dies[die].n_susp_reads) - reads0,
           n_row
           ));
    if (pe_ends(die, t0, $realtime) != 1)
      fail($sformatf("the erase ended %0d times", pe_ends(die, t0, $realtime)));
    env.err.mode = ERR_ZERO;
    wait_all(400_000);
  endtask

endclass
