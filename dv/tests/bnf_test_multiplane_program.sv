// multiplane_program: programs to both planes of a die leave as one multi-plane program.
//
// Die scheduler, "Multi-plane pairing" (P2: two programs of one die's queue, opposite planes,
// the same page and code; P3: both staged) and Channel sequencer, "Multi-plane commands"
// (80h-address-data-11h, then 80h-address-data-10h; the status of each plane by 78h). Per die a
// blocker program keeps the die busy while plane pairs (same page, blocks 2b and 2b + 1) queue
// behind it. Expected: the die model counts multi-plane programs on every die (at least one per
// die, and at least half of the pairs in each part), the PHY checker sees only well-formed
// multi-plane sequences, and every page reads back as programmed (scoreboard). Then a plane
// failure (the die model's per-plane program-fail knob, given to the reference model as well):
// in a multi-plane program one plane's page fails, first on plane 1, then on plane 0; only that
// command completes with PROG_FAIL, the other plane's page is programmed and reads back.
// Then a write-path CRC mismatch (one data bit of the first codeword of one plane's program
// flipped in the buffer through the backdoor of bnf_test_base, given to the reference model as
// well), first in plane two, then in plane one, of a pair queued behind a long erase (Channel
// sequencer, "Multi-plane commands", errors): the die is reset, both commands of the pair
// complete with INT_DATA_ERR and are logged, neither page is programmed (firmware would send
// them again from host memory). Plane two's mismatch: 11h for plane one, FFh instead of 10h;
// plane one's: FFh instead of 11h, plane two not sent; no 10h either way.
// Parts (+PART): 0 the plane pairs of the dies at chip enables 0 .. DIES_PER_CH / 2 - 1 of
// every channel and their read-back, 2 those of the other dies, 1 the two plane failures and
// the two write-path CRC mismatches.
class bnf_test_multiplane_program extends bnf_test_mp_base;

  // Erase time of the die that holds the CRC pair back: long enough to stage both programs
  // (eight codewords each at enterprise-8ch) and find and corrupt one of them in the buffer.
  localparam int T_BERS_CRC = 40000;

  function new(bnf_env env);
    super.new("multiplane_program", env);
  endfunction

  virtual task body();
    int pairs;
    env.set_array_times(400, 3000, 2000);
    env.err.mode = ERR_ZERO;
    pairs = (NUM_DIES >= 32) ? 2 : 4;
    // Both programs of a pair must be staged at once: at boot-2ch (16 buffer slots, 4 kept for
    // reads) a page is four codewords.
    env.fw.cw_per_page = (BUF_SLOTS >= 64) ? 8 : 4;
    init_env();
    if (failed()) return;
    if (in_part(0)) pairs_round(pairs, 0);
    if (!failed() && in_part(2)) pairs_round(pairs, 1);
    if (failed() || !in_part(1)) return;
    plane_fail(NUM_DIES - 1, 1);
    if (failed()) return;
    plane_fail(0, 0);
    if (failed()) return;
    plane_crc(NUM_DIES - 1, 1);
    if (failed()) return;
    plane_crc(0, 0);
  endtask

  // Per die of one half of every channel's dies (half 0: chip enables 0 .. DIES_PER_CH / 2 - 1,
  // half 1: the others) a blocker program and pairs plane pairs behind it; every page read
  // back. The dies take their commands in channel-first order, so that the DMA, which stages
  // in submission order, spreads the write slots over the channels and every channel works at
  // once.
  task pairs_round(int pairs, int half);
    int mp0[NUM_DIES];
    int dl[$];
    int n_mp;
    bnf_desc progs[$];
    bnf_desc d;
    for (int i = 0; i < NUM_DIES; i++) begin
      if (i / NUM_CH / (DIES_PER_CH / 2) == half) dl.push_back(die_striped(i));
    end
    foreach (mp0[k]) mp0[k] = env.dies[k].n_mp_prog;
    foreach (dl[i]) begin
      int k;
      k = dl[i];
      d = env.new_program(RING_HOST_WR, k, env.make_row(40, 0));
      env.submit(d);
      for (int j = 0; j < pairs; j++) begin
        int pg;
        pg = env.rng.range(0, 255);
        for (int pl = 0; pl < 2; pl++) begin
          d = env.new_program(RING_HOST_WR, k, prow(100 + j, pl, pg));
          env.submit(d);
          progs.push_back(d);
        end
      end
    end
    wait_all(3_000_000);
    if (failed()) return;
    n_mp = 0;
    foreach (dl[i]) begin
      int n;
      n = env.dies[dl[i]].n_mp_prog - mp0[dl[i]];
      n_mp += n;
      if (n < 1)
        fail($sformatf("die %0d: no multi-plane program of %0d plane pairs", dl[i], pairs));
    end
    bnf_report::info(1, name, $sformatf(
                     "%0d multi-plane programs of %0d plane pairs", n_mp, pairs * dl.size()));
    if (2 * n_mp < pairs * dl.size())
      fail($sformatf("%0d multi-plane programs of %0d plane pairs", n_mp, pairs * dl.size()));
    foreach (progs[i]) begin
      d = env.new_read(RING_HOST_RD, progs[i].die, int'(progs[i].row), 0, env.fw.cw_per_page);
      env.submit(d);
    end
    wait_all(3_000_000);
  endtask

  // A multi-plane program on die k whose plane bad fails.
  task plane_fail(int k, int bad);
    bnf_desc p[2];
    bnf_desc d;
    int mp0;
    int pf0;
    int pg;
    pg  = env.rng.range(0, 255);
    mp0 = env.dies[k].n_mp_prog;
    pf0 = env.dies[k].n_plane_fail;
    d   = env.new_program(RING_HOST_WR, k, env.make_row(42 + bad, 0));
    env.submit(d);
    for (int pl = 0; pl < 2; pl++) begin
      p[pl] = env.new_program(RING_HOST_WR, k, prow(120 + bad, pl, pg));
      if (pl == bad) begin
        env.dies[k].prog_fail_row[int'(p[pl].row)] = 1'b1;
        env.model.prog_fail_key[env.model.key(k, int'(p[pl].row))] = 1'b1;
      end
    end
    env.submit(p[0]);
    env.submit(p[1]);
    wait_all(2_000_000);
    if (failed()) return;
    if (env.dies[k].n_mp_prog == mp0)
      fail($sformatf("die %0d: the plane-failure pair did not leave as a multi-plane program", k));
    if (env.dies[k].n_plane_fail != pf0 + 1)
      fail($sformatf("die %0d: %0d plane failures, expected 1", k, env.dies[k].n_plane_fail - pf0));
    if (env.dies[k].is_programmed(int'(p[bad].row)))
      fail($sformatf("die %0d: the failed plane's page %05h holds data", k, p[bad].row));
    if (!env.dies[k].is_programmed(int'(p[1-bad].row)))
      fail($sformatf("die %0d: the good plane's page %05h was not programmed", k, p[1-bad].row));
    if (env.completed.exists(
            int'(p[bad].cid)
        ) && env.cpl_of[int'(p[bad].cid)].status() != ST_PROG_FAIL)
      fail("the failed plane's command did not complete with PROG_FAIL");
    d = env.new_read(RING_HOST_RD, k, int'(p[1-bad].row), 0, env.fw.cw_per_page);
    run_one(d, 1_000_000);
  endtask

  // A multi-plane program on die k whose plane-bad page (bad 0: plane one, the pair's head,
  // submitted first; 1: plane two) fails the write-path CRC: both commands fail and are logged.
  task plane_crc(int k, int bad);
    bnf_desc p[2];
    bnf_desc er;
    int pg;
    int slot;
    int t_bers0;
    int mp0;
    int first0;
    int reset0;
    int progs0;
    int resets0;
    logic [127:0] recs[$];
    pg = env.rng.range(0, 255);
    // Earlier failures of this part left records: read them out first.
    env.fw.read_log(recs);
    recs.delete();
    t_bers0 = env.dies[k].t_bers;
    env.dies[k].t_bers = T_BERS_CRC;
`ifdef BNF_GLS
    gls_unavailable("plane_crc");
    return;
`else
    mp0 = bnf_tb.u_dut.u_sched.u_bnf_sched_pair_chk.n_mp_ops;
`endif
    first0 = env.dies[k].prog_first_row.size();
    reset0 = env.dies[k].prog_reset_row.size();
    er = env.new_erase(RING_MAINT, k, env.make_row(44 + bad, 0));
    env.submit(er);
    env.wait_cycles(500);
    for (int pl = 0; pl < 2; pl++)
      p[pl] = env.new_program(RING_HOST_WR, k, prow(130 + bad, pl, pg));
    // The prediction is made at submission: the model learns of the fault first. A mismatch
    // fails both commands of a multi-plane program, and which commands pair is the scheduler's
    // choice; this test makes the two a pair (queued together behind the erase, checked below),
    // so the model is told of both.
    env.model.wcrc_bad_key[env.model.key(k, int'(p[0].row))] = 1'b1;
    env.model.wcrc_bad_key[env.model.key(k, int'(p[1].row))] = 1'b1;
    env.submit(p[0]);
    env.submit(p[1]);
    slot = -1;
    for (int t = 0; t < 800 && slot < 0; t++) begin
      env.wait_cycles(50);
      slot = buf_find_slot(p[bad]);
    end
    if (slot < 0) begin
      fail($sformatf("die %0d: the plane-%0d program never appeared in the codeword buffer", k, bad
           ));
      return;
    end
    // Let the staging and the encoder finish before the flip (nothing rewrites data words).
    env.wait_cycles(2000);
    if (env.completed.exists(int'(er.cid))) begin
      fail("the erase ended before the codeword was corrupted; the test lost its window");
      return;
    end
    buf_flip_bit(slot);
    progs0  = env.dies[k].n_progs;
    resets0 = env.dies[k].n_resets;
    wait_all(2_000_000);
    env.dies[k].t_bers = t_bers0;
    if (failed()) return;
`ifndef BNF_GLS
    if (bnf_tb.u_dut.u_sched.u_bnf_sched_pair_chk.n_mp_ops != mp0 + 1)
      fail($sformatf("die %0d: the CRC pair did not leave as one multi-plane operation", k));
`endif
    if (env.dies[k].n_resets != resets0 + 1)
      fail($sformatf("die %0d: %0d die resets, expected 1", k, env.dies[k].n_resets - resets0));
    if (env.dies[k].n_progs != progs0)
      fail($sformatf(
           "die %0d: %0d program confirms (10h), expected none", k, env.dies[k].n_progs - progs0));
    if (env.dies[k].prog_reset_row.size() != reset0 + 1 ||
        env.dies[k].prog_reset_row[reset0] != int'(p[bad].row))
      fail($sformatf("die %0d: the reset did not end the data-in of page %05h", k, p[bad].row));
    // Plane two's mismatch comes after plane one's 11h; plane one's replaces it.
    if (env.dies[k].prog_first_row.size() != first0 + bad ||
        (bad == 1 && env.dies[k].prog_first_row[first0] != int'(p[0].row)))
      fail($sformatf(
           "die %0d: %0d first-plane confirms (11h), expected %0d for page %05h",
           k,
           env.dies[k].prog_first_row.size() - first0,
           bad,
           p[0].row
           ));
    for (int pl = 0; pl < 2; pl++) begin
      if (env.dies[k].is_programmed(int'(p[pl].row)))
        fail($sformatf("die %0d: plane %0d's page %05h holds data", k, pl, p[pl].row));
      if (!env.completed.exists(
              int'(p[pl].cid)
          ) || env.cpl_of[int'(p[pl].cid)].status() != ST_INT_DATA_ERR)
        fail($sformatf("plane %0d's command did not complete with INT_DATA_ERR", pl));
    end
    // Both commands logged (Registers page, "Error log": command id [15:0], status [23:16]).
    env.fw.read_log(recs);
    if (recs.size() != 2)
      fail($sformatf("%0d error-log records after the CRC pair, expected 2", recs.size()));
    foreach (recs[i]) begin
      if (recs[i][23:16] !== ST_INT_DATA_ERR || (recs[i][15:0] !== p[0].cid &&
                                                 recs[i][15:0] !== p[1].cid))
        fail($sformatf(
             "error-log record %0d: cid %04h status %02h", i, recs[i][15:0], recs[i][23:16]));
    end
    if (recs.size() == 2 && recs[0][15:0] === recs[1][15:0])
      fail("both error-log records name the same command");
  endtask

endclass
