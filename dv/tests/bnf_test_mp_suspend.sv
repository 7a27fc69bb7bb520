// mp_suspend: a multi-plane program and a multi-plane erase suspended for a read, then their
// per-plane status after the resume.
//
// Die scheduler, "Multi-plane pairing" (P6) and "Suspend" (S1, S2); Channel sequencer,
// "Multi-plane commands" (the status of each plane by 78h at the end of the operation) and
// "Suspend and resume". Pairing and suspend on, cache reads off, T_PE PHY cycles of program
// and erase time. On die K, a page of block 10 is programmed first. (1) Two programs of one
// page on both planes (blocks 40, 41), plane 1's page set to fail (the die model's per-plane
// program-fail knob, given to the reference model too); once the die programs, a read of the
// block-10 page. (2) Two erases of blocks 60 and 61, each holding a page, plane 0's block set to
// fail, queued behind an erase of block 52 that the idle die takes alone; once the die erases
// the pair, a read of the block-10 page. Expected per round: the pair left as one
// multi-plane operation, the die suspended once and resumed once, the read served while
// suspended (its data checked by the scoreboard) and the operation ended once after the resume;
// the completions with the statuses the model predicts (plane 1's program PROG_FAIL, plane 0's
// erase ERASE_FAIL, the other plane OK); the good plane's page programmed (and read back) or
// erased, the failed plane's page left as it was. The PHY checker must pass the read between
// the multi-plane confirm and the per-plane status reads that follow the resume.
class bnf_test_mp_suspend extends bnf_test_suspend_base;

  localparam int T_PE = (NUM_CH >= 8) ? 3000 : 6000;

  int k;
  int rd_row;

  function new(bnf_env env);
    super.new("mp_suspend", env);
  endfunction

  function int prow(int blk, int pl, int pg);
    return env.make_row(2 * blk + pl, pg);
  endfunction

  // Round checks from t0: one multi-plane operation (n_mp before), one suspend held, one
  // resume, n_rd reads while suspended (reads0 before), one operation end after the resume.
  function void check_round(string what, int n_mp_now, int n_mp, realtime t0, int reads0);
    if (n_mp_now != n_mp + 1)
      fail($sformatf("%s: %0d multi-plane operations, expected 1", what, n_mp_now - n_mp));
    if (susp_cmds(k, t0, $realtime) != 1)
      fail($sformatf("%s: %0d suspend commands, expected 1", what, susp_cmds(k, t0, $realtime)));
    if (helds_after(k, t0) != 1)
      fail($sformatf("%s: die suspended %0d times, expected 1", what, helds_after(k, t0)));
    if (resumes_after(k, t0) != 1)
      fail($sformatf("%s: %0d resumes, expected 1", what, resumes_after(k, t0)));
    if (int'(env.dies[k].n_susp_reads) - reads0 != 1)
      fail(
          $sformatf(
          "%s: %0d reads while suspended, expected 1", what, int'(env.dies[k].n_susp_reads) - reads0
          ));
    if (pe_ends(k, t0, $realtime) != 1)
      fail($sformatf("%s: %0d operation ends, expected 1", what, pe_ends(k, t0, $realtime)));
    if (pe_end_before_resume(k, t0))
      fail($sformatf("%s: the operation ended before its resume", what));
    if (failed())
      bnf_report::info(0, name, $sformatf("%s: die %0d:%s", what, k, die_story(k, t0, $realtime)));
  endfunction

  // The read of the block-10 page while die k runs operation st; waits for every command.
  task read_during(bnf_die_state_e st, string what);
    bnf_desc r;
    bit ok;
    wait_die_state(k, st, 400_000, ok);
    if (!ok) return;
    r = env.new_read(RING_HOST_RD, k, rd_row, 0, env.fw.cw_per_page);
    env.submit(r);
    wait_all(2_000_000);
  endtask

  task program_round();
    bnf_desc p[2];
    realtime t0;
    int n_mp;
    int reads0;
    int pg;
    pg = env.rng.range(0, 255);
    n_mp = env.dies[k].n_mp_prog;
    reads0 = int'(env.dies[k].n_susp_reads);
    t0 = $realtime;
    for (int pl = 0; pl < 2; pl++) p[pl] = env.new_program(RING_HOST_WR, k, prow(20, pl, pg));
    env.dies[k].prog_fail_row[int'(p[1].row)] = 1'b1;
    env.model.prog_fail_key[env.model.key(k, int'(p[1].row))] = 1'b1;
    env.submit(p[0]);
    env.submit(p[1]);
    read_during(DS_PROGRAM, "program pair");
    if (failed()) return;
    check_round("program pair", env.dies[k].n_mp_prog, n_mp, t0, reads0);
    if (env.cpl_of[int'(p[1].cid)].status() != ST_PROG_FAIL ||
        env.cpl_of[int'(p[0].cid)].status() != ST_OK)
      fail($sformatf(
           "program pair: statuses %02h, %02h, expected OK and PROG_FAIL",
           env.cpl_of[int'(p[0].cid)].status(),
           env.cpl_of[int'(p[1].cid)].status()
           ));
    if (env.dies[k].is_programmed(int'(p[1].row)))
      fail($sformatf("program pair: the failed plane's page %05h holds data", p[1].row));
    if (!env.dies[k].is_programmed(int'(p[0].row)))
      fail($sformatf("program pair: the good plane's page %05h was not programmed", p[0].row));
    if (failed()) return;
    run_one(env.new_read(RING_HOST_RD, k, int'(p[0].row), 0, env.fw.cw_per_page));
  endtask

  task erase_round();
    bnf_desc e[2];
    bnf_desc blk;
    bit ok;
    realtime t0;
    int rows[2];
    int n_mp;
    int reads0;
    for (int pl = 0; pl < 2; pl++) begin
      rows[pl] = prow(30, pl, env.rng.range(0, 255));
      run_one(env.new_program(RING_HOST_WR, k, rows[pl]));
    end
    if (failed()) return;
    n_mp = env.dies[k].n_mp_erase;
    reads0 = int'(env.dies[k].n_susp_reads);
    env.dies[k].erase_fail_block[rows[0]>>8] = 1'b1;
    env.model.erase_fail_key[env.model.key(k, rows[0]&32'hFFF00)] = 1'b1;
    // A blocker erase, issued alone to the idle die, keeps the die busy until both erases of
    // the pair are queued.
    blk = env.new_erase(RING_MAINT, k, env.make_row(52, 0));
    env.submit(blk);
    for (int pl = 0; pl < 2; pl++) e[pl] = env.new_erase(RING_MAINT, k, rows[pl]);
    env.submit(e[0]);
    env.submit(e[1]);
    env.wait_cid(blk.cid, 400_000, ok);
    if (!ok) begin
      fail($sformatf("no completion of the blocker %s", blk.sprint()));
      return;
    end
    t0 = $realtime;
    read_during(DS_ERASE, "erase pair");
    if (failed()) return;
    check_round("erase pair", env.dies[k].n_mp_erase, n_mp, t0, reads0);
    if (env.cpl_of[int'(e[0].cid)].status() != ST_ERASE_FAIL ||
        env.cpl_of[int'(e[1].cid)].status() != ST_OK)
      fail($sformatf(
           "erase pair: statuses %02h, %02h, expected ERASE_FAIL and OK",
           env.cpl_of[int'(e[0].cid)].status(),
           env.cpl_of[int'(e[1].cid)].status()
           ));
    if (!env.dies[k].is_programmed(rows[0]))
      fail($sformatf("erase pair: the failed plane's block lost page %05h", rows[0]));
    if (env.dies[k].is_programmed(rows[1]))
      fail($sformatf("erase pair: the good plane's page %05h was not erased", rows[1]));
  endtask

  virtual task body();
    env.set_array_times(400, T_PE, T_PE);
    env.err.mode = ERR_ZERO;
    env.fw.mp_en = 1'b1;
    env.fw.susp_en = 1'b1;
    env.fw.cache_en = 1'b0;
    // Both programs of the pair staged at once: at boot-2ch (16 slots, 4 kept for reads) four
    // codewords a page.
    env.fw.cw_per_page = (BUF_SLOTS >= 64) ? 8 : 4;
    init_env();
    if (failed()) return;
    k = env.rng.range(0, NUM_DIES - 1);
    rd_row = env.make_row(10, env.rng.range(0, 255));
    run_one(env.new_program(RING_HOST_WR, k, rd_row));
    if (failed()) return;
    program_round();
    if (failed()) return;
    erase_round();
  endtask

endclass
