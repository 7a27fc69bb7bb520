// multiplane_read: reads of both planes of a die pair into one multi-plane read.
//
// Die scheduler, "Multi-plane pairing" (P2: two reads of one queue, opposite planes, the same
// page, cw_cnt + cw_cnt2 <= 8) and Channel sequencer, "Multi-plane commands" (00h-address-32h,
// 00h-address-30h, one slot reservation for both, then per plane 06h-address-E0h and its
// data-out). With the recovery ladder of bnf_test_rcv_base (reliability mode, two codewords per
// page), per die a blocker read keeps the die busy while a plane pair queues (the blocker on
// plane 1 and the pair's head on plane 0, so that the blocker has no cache-read successor: a
// die with an open chain takes no pair). Expected: every
// die reads a multi-plane pair, the data is correct (scoreboard, per codeword). Then on one die
// the plane-1 page is set (search_page) so that the first read fails both hard decoders and
// step 0 of the retry ladder corrects it: that plane's command goes up the ladder alone (its
// re-reads are single-plane reads at the ladder's offset, the die model's read log), the
// other plane's completes from the multi-plane read, and both return correct data.
// Parts (+PART): 0 the pairs of every die, 1 the pair whose plane 1 needs the ladder (with the
// page its blocker reads programmed first).
class bnf_test_multiplane_read extends bnf_test_rcv_base;

  function new(bnf_env env);
    super.new("multiplane_read", env);
  endfunction

  function int prow(int blk, int pl, int pg);
    return env.make_row(2 * blk + pl, pg);
  endfunction

  virtual task body();
    int rows[NUM_DIES][2];
    int pg;
    page_err_t cand[$];
    int k;
    int n0;
    int n_good;
    int n_bad_mp;
    int n_bad_sp;
    setup_ladder();
    env.set_array_times(1500, 2500, 3000);
    init_env();
    if (failed()) return;
    if (in_part(0)) pairs_round();
    if (failed() || !in_part(1)) return;
    k = NUM_DIES - 1;
    // The blocker's page, when part 0 has not programmed it.
    if (!in_part(0)) program_page(k, env.make_row(71, 0));
    if (failed()) return;
    // One plane beyond bit-flip and hard min-sum at the default offset: ladder step 0.
    pg = env.rng.range(0, 255);
    for (int pl = 0; pl < 2; pl++) begin
      rows[k][pl] = prow(80, pl, pg);
      program_page(k, rows[k][pl]);
    end
    if (failed()) return;
    cand = '{'{0.35, OFFS[0]}, '{0.30, OFFS[0]}, '{0.33, OFFS[0]}, '{0.37, OFFS[0]}};
    if (!search_page("plane 1", k, rows[k][1], 0, cand, TIER_RETRY, 1, 1'b1, 1'b0)) return;
    n0 = env.dies[k].plane_rd_row.size();
    submit_read(k, env.make_row(71, 0), 0, 2);
    submit_read(k, rows[k][0], 0, 2);
    submit_read(k, rows[k][1], 0, 2);
    wait_all(2_000_000);
    if (failed()) return;
    n_good   = 0;
    n_bad_mp = 0;
    n_bad_sp = 0;
    for (int i = n0; i < env.dies[k].plane_rd_row.size(); i++) begin
      if (env.dies[k].plane_rd_row[i] == rows[k][0]) n_good++;
      if (env.dies[k].plane_rd_row[i] == rows[k][1]) begin
        if (env.dies[k].plane_rd_mp[i]) n_bad_mp++;
        else n_bad_sp++;
      end
    end
    bnf_report::info(1, name, $sformatf(
                     "die %0d: good plane read %0d times, bad plane %0d multi-plane and %0d single",
                     k,
                     n_good,
                     n_bad_mp,
                     n_bad_sp
                     ));
    if (n_good != 1 || n_bad_mp != 1)
      fail($sformatf(
           "the pair was not read once as one multi-plane read (%0d, %0d)", n_good, n_bad_mp));
    if (n_bad_sp < 1) fail("the failing plane had no single-plane re-read");
    if (n_good == 1 && n_bad_mp == 1 && n_bad_sp >= 1) env.cov.cg_mp.sample(MK_READ, 1);
  endtask

  // Per die a blocker read and a plane pair of reads queued behind it.
  task pairs_round();
    int mp0 [NUM_DIES];
    int rows[NUM_DIES] [2];
    int pg;
    int grp;
    // The three pages of every die, programmed on all dies at once (dies in channel-first
    // order, so that the staged programs spread over the channels).
    for (int i = 0; i < NUM_DIES; i++) begin
      int d;
      d  = die_striped(i);
      pg = env.rng.range(0, 255);
      for (int pl = 0; pl < 2; pl++) begin
        rows[d][pl] = prow(60, pl, pg);
        env.submit(env.new_program(RING_HOST_WR, d, rows[d][pl]));
      end
      env.submit(env.new_program(RING_HOST_WR, d, env.make_row(71, 0)));
    end
    wait_all(2_000_000);
    if (failed()) return;
    foreach (mp0[d]) mp0[d] = env.dies[d].n_mp_read;
    // Three commands per die, in groups of dies whose commands all hold a tag at once
    // (enterprise-8ch: 21 dies of 64 tags; boot-2ch: 2 of 8), so that both reads of a pair are
    // queued while the blocker runs; dies in channel-first order, a group waited for before
    // the next.
    grp = NUM_TAGS / 3;
    for (int i = 0; i < NUM_DIES; i++) begin
      int d;
      d = die_striped(i);
      submit_read(d, env.make_row(71, 0), 0, 2);
      submit_read(d, rows[d][0], 0, 2);
      submit_read(d, rows[d][1], 0, 2);
      if ((i + 1) % grp == 0) wait_all(1_000_000);
    end
    wait_all(2_000_000);
    if (failed()) return;
    for (int d = 0; d < NUM_DIES; d++)
      if (env.dies[d].n_mp_read == mp0[d]) fail($sformatf("die %0d: no multi-plane read", d));
  endtask

endclass
