// suspend_mix: the suspend cases of each kind of operation that the other suspend tests leave
// to one kind: the resume by read count and the die reset of an erase, the resume by time, the
// re-reads and the soft reads of a program.
//
// Die scheduler, "Suspend and resume" (S2 reads served while suspended, S4 resume at the read
// count or the time limit, S7 die reset, S9 a read not served waits for the operation's end)
// and Channel sequencer, "Suspend and resume" (reset while suspended). Pages are programmed on
// two dies of different channels first; pairing and chaining are off, so that every read is
// one page-read command of the die. Phases:
// (1) SUSP_LIMIT at two reads, a long erase on die A and four reads of A: one suspend, exactly
//     two array reads while suspended, one resume, the other two array reads after the erase's
//     end, the erase ends once and completes with success.
// (2) SUSP_LIMIT at 255 reads and a time limit shorter than one read served while suspended, a
//     long program on die B and four reads of B, then a long erase on die A and four reads of
//     A: one suspend, exactly one array read while suspended, one resume no earlier than the
//     time limit after the suspend, the other three array reads after the operation's end,
//     which completes with success.
// (3) A long erase on die A of a block that holds a page, a read of A that sticks busy while
//     the erase is suspended: its time-out's die reset loses the erase, which completes once
//     with TIMEOUT and no resume command; the read is retried and correct, the die stays
//     online: the block is erased again with success, and a read of another page of A is
//     correct.
// (4) A long program on die B and a one-codeword read of B whose codeword needs the whole retry
//     ladder and then soft decoding (cell noise chosen with the reference model's ladder),
//     SUSP_LIMIT at its maximum: every array read of the page (the first read, a re-read per
//     retry step at its offset, the three soft reads) and the read-offset set-features while
//     suspended, then one resume; the program ends once, after the resume, with success.
// Every read's status, decode summary and data are checked against the model by the
// scoreboard; the programmed pages read back correct at the end.
class bnf_test_suspend_mix extends bnf_test_suspend_base;

  function new(bnf_env env);
    super.new("suspend_mix", env);
  endfunction

  task wait_list(bnf_desc l[$], string what, int unsigned max_cycles = 3_000_000);
    bit ok;
    foreach (l[i]) begin
      env.wait_cid(l[i].cid, max_cycles, ok);
      if (!ok) begin
        fail($sformatf("%s: no completion of %s", what, l[i].sprint()));
        return;
      end
    end
  endtask

  // One suspend command, one suspended state and n_res resumes of die since t0, n_rd array
  // reads while suspended since reads0, n_end ends of a program or erase.
  function void check_one_suspend(string what, int die, realtime t0, int reads0, int n_rd,
                                  int n_res, int n_end);
    int n;
    n = susp_cmds(die, t0, $realtime);
    if (n != 1) fail($sformatf("%s: %0d suspend commands to die %0d, expected 1", what, n, die));
    n = helds_after(die, t0);
    if (n != 1) fail($sformatf("%s: die %0d suspended %0d times, expected 1", what, die, n));
    n = resumes_after(die, t0);
    if (n != n_res)
      fail($sformatf("%s: %0d resume commands to die %0d, expected %0d", what, n, die, n_res));
    n = int'(env.dies[die].n_susp_reads) - reads0;
    if (n != n_rd)
      fail($sformatf(
           "%s: %0d array reads of die %0d while suspended, expected %0d (%s)",
           what,
           n,
           die,
           n_rd,
           die_story(
               die, t0, $realtime
           )
           ));
    n = pe_ends(die, t0, $realtime);
    if (n != n_end)
      fail($sformatf("%s: %0d program or erase ends on die %0d, expected %0d", what, n, die, n_end
           ));
  endfunction

  // Array reads of die after the last end of a program or erase since t0.
  function int reads_after_end(int die, realtime t0);
    realtime t_end;
    int n;
    t_end = 0;
    foreach (env.dies[die].pe_end_t[i])
    if (env.dies[die].pe_end_t[i] > t0) t_end = env.dies[die].pe_end_t[i];
    n = 0;
    foreach (env.dies[die].read_cmd_t[i]) if (env.dies[die].read_cmd_t[i] > t_end) n++;
    return n;
  endfunction

  // (1) resume at the read count during an erase
  task phase_count(int die);
    bnf_desc l[$];
    bnf_desc pe;
    bit ok;
    realtime t0;
    int reads0;
    int after;
    set_susp_limit(2, 1024);
    env.wait_cycles(500);
    t0 = $realtime;
    reads0 = env.dies[die].n_susp_reads;
    start_pe(1'b1, die, env.make_row(30, 0), pe, ok);
    if (!ok) return;
    env.wait_cycles(500);
    for (int k = 0; k < 4; k++)
      l.push_back(env.new_read(
                  (k % 2 != 0) ? RING_BG : RING_HOST_RD, die, env.make_row(10 + k, 0), 2 * k, 2));
    foreach (l[i]) env.submit(l[i]);
    l.push_back(pe);
    wait_list(l, "phase 1");
    if (failed()) return;
    check_one_suspend("phase 1 (erase, read limit 2)", die, t0, reads0, 2, 1, 1);
    after = reads_after_end(die, t0);
    if (after != 2)
      fail($sformatf(
           "phase 1: %0d array reads of die %0d after the erase's end, expected 2 (%s)",
           after,
           die,
           die_story(
               die, t0, $realtime
           )
           ));
    set_susp_limit(8, 1024);
  endtask

  // (2) resume at the time limit during a program or an erase
  task phase_time(int die, bit is_erase);
    localparam int TimeUnits = 40;  // 2,560 core cycles
    bnf_desc l[$];
    bnf_desc pe;
    bit ok;
    realtime t0;
    realtime t_susp;
    realtime t_res;
    int reads0;
    int after;
    string what;
    what = is_erase ? "phase 2 (erase, time limit)" : "phase 2 (program, time limit)";
    set_susp_limit(255, TimeUnits);
    env.wait_cycles(500);
    t0 = $realtime;
    reads0 = env.dies[die].n_susp_reads;
    start_pe(is_erase, die, is_erase ? env.make_row(31, 0) : env.make_row(20, 0), pe, ok);
    if (!ok) return;
    env.wait_cycles(500);
    for (int k = 0; k < 4; k++)
      l.push_back(env.new_read(RING_HOST_RD, die, env.make_row(10 + k, 1), 2 * k, 2));
    foreach (l[i]) env.submit(l[i]);
    l.push_back(pe);
    wait_list(l, what);
    if (failed()) return;
    check_one_suspend(what, die, t0, reads0, 1, 1, 1);
    after = reads_after_end(die, t0);
    if (after != 3)
      fail($sformatf(
           "%s: %0d array reads of die %0d after the operation's end, expected 3 (%s)",
           what,
           after,
           die,
           die_story(
               die, t0, $realtime
           )
           ));
    // The limit counts from the suspend's issue, a few cycles before its command on the bus,
    // in whole ticks of 64 core cycles: one tick of slack.
    t_susp = first_susp(die, t0);
    t_res  = last_resume(die, t0);
    if (t_res - t_susp < (TimeUnits - 1) * 64 * CLK_PERIOD_NS)
      fail($sformatf(
           "%s: resume %0.0f ns after the suspend, before the time limit of %0.0f ns",
           what,
           t_res - t_susp,
           TimeUnits * 64 * CLK_PERIOD_NS
           ));
    set_susp_limit(8, 1024);
  endtask

  // (3) a die reset while an erase is suspended
  task phase_reset(int die);
    bnf_desc l[$];
    bnf_desc pe;
    bnf_desc r;
    bit ok;
    realtime t0;
    int rst0;
    int srst0;
    int reads0;
    int n;
    env.fw.wr(R_TO_READ_PROG, {env.fw.to_prog[15:0], 16'd3});
    env.wait_cycles(500);
    t0 = $realtime;
    rst0 = env.dies[die].n_resets;
    srst0 = env.dies[die].n_susp_reset;
    reads0 = env.dies[die].n_susp_reads;
    // The erase is lost by the die reset and completes with TIMEOUT without a retry (Channel
    // sequencer, "Suspend and resume"); the die is not taken offline, which the model assumes
    // for an erase's TIMEOUT (retries exhausted): its offline mark is taken back before the
    // next command is predicted.
    env.model.expect_die_fail(die, ST_TIMEOUT);
    start_pe(1'b1, die, env.make_row(40, 0), pe, ok);
    env.model.offline.delete(die);
    if (!ok) return;
    env.wait_cycles(500);
    env.dies[die].stuck_busy_n = 1;
    r = env.new_read(RING_HOST_RD, die, env.make_row(11, 0), 0, 2);
    env.submit(r);
    l.push_back(r);
    l.push_back(pe);
    wait_list(l, "phase 3");
    if (failed()) return;
    env.fw.wr(R_TO_READ_PROG, {env.fw.to_prog[15:0], env.fw.to_read[15:0]});
    // the stuck read's page-read command ran while suspended; the lost erase never ends on the
    // die and gets no resume command
    check_one_suspend("phase 3 (erase, die reset)", die, t0, reads0, 1, 0, 0);
    n = int'(env.dies[die].n_resets) - rst0;
    if (n != 1 || int'(env.dies[die].n_susp_reset) - srst0 != 1)
      fail($sformatf(
           "phase 3: %0d die resets (%0d while suspended), expected 1",
           n,
           int'(env.dies[die].n_susp_reset) - srst0
           ));
    if (env.dies[die].stuck_busy_n != 0) fail("phase 3: the read never stuck busy");
    // the die is online: the block erased again, another page read
    l.delete();
    l.push_back(env.new_erase(RING_MAINT, die, env.make_row(40, 0)));
    l.push_back(env.new_read(RING_HOST_RD, die, env.make_row(12, 0), 4, 2));
    foreach (l[i]) env.submit(l[i]);
    wait_list(l, "phase 3 (after the reset)");
  endtask

  // The lowest cell noise at which the model's ladder needs soft decoding and succeeds on the
  // codeword of d; 0 when none in the range searched.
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
      if (p.cw_tier[0] == TIER_SOFT && p.cw_status[0] == ST_OK) return s;
    end
    return 0.0;
  endfunction

  // (4) the retry ladder and the soft reads of a read while a program is suspended
  task phase_soft(int die, int row);
    bnf_desc pe;
    bnf_desc r;
    bit ok;
    real sigma;
    realtime t0;
    int reads0;
    int feat0;
    int rd_idx0;
    int n_row;
    set_susp_limit(255, 16'hFFFF);
    env.err.mode = ERR_RELIAB;
    env.err.opt_default = 0;
    r = env.new_read(RING_HOST_RD, die, row, 1, 1);
    sigma = find_sigma(r);
    if (sigma == 0.0) begin
      fail("phase 4: no cell noise found at which only soft decoding corrects the codeword");
      return;
    end
    env.err.sigma = sigma;
    bnf_report::info(1, name, $sformatf("phase 4: cell noise %0.3f", sigma));
    // the program, long enough to be running whatever the recovery takes
    env.set_array_times(500, 40_000, 15_000);
    t0 = $realtime;
    reads0 = env.dies[die].n_susp_reads;
    feat0 = env.dies[die].n_susp_feat;
    rd_idx0 = env.dies[die].susp_rd_row.size();
    start_pe(1'b0, die, env.make_row(20, 1), pe, ok);
    if (!ok) return;
    env.wait_cycles(500);
    env.submit(r);
    env.wait_cid(r.cid, 3_000_000, ok);
    if (!ok) begin
      fail("phase 4: no completion of the read");
      return;
    end
    env.wait_cid(pe.cid, 3_000_000, ok);
    if (!ok) begin
      fail("phase 4: no completion of the program");
      return;
    end
    env.err.mode = ERR_ZERO;
    if (failed()) return;
    n_row = check_ladder_suspended("phase 4: ", "program", die, row, t0, rd_idx0, feat0);
    check_one_suspend("phase 4 (program, ladder and soft reads)", die, t0, reads0, n_row, 1, 1);
    set_susp_limit(8, 1024);
  endtask

  virtual task body();
    int da;
    int db;
    bnf_desc l[$];
    env.set_array_times(500, 1500, 2000);
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = 4;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.fw.mp_en = 1'b0;
    env.fw.cache_en = 1'b0;
    init_env();
    if (failed()) return;
    start_mon();
    da = 0;
    db = NUM_DIES - 1;
    // pages to read: blocks 10 to 13, pages 0 and 1, on both dies; a page in block 40 of A
    for (int k = 0; k < 2; k++) begin
      int d;
      d = (k == 0) ? da : db;
      for (int b = 10; b < 14; b++)
      for (int pg = 0; pg < 2; pg++)
      l.push_back(env.new_program(RING_HOST_WR, d, env.make_row(b, pg)));
    end
    l.push_back(env.new_program(RING_HOST_WR, da, env.make_row(40, 3)));
    foreach (l[i]) env.submit(l[i]);
    wait_all(2_000_000);
    if (failed()) return;
    l.delete();
    env.set_array_times(500, 12_000, 15_000);
    phase_count(da);
    if (failed()) return;
    phase_time(db, 1'b0);
    if (failed()) return;
    phase_time(da, 1'b1);
    if (failed()) return;
    phase_reset(da);
    if (failed()) return;
    env.err.mode = ERR_ZERO;
    phase_soft(db, env.make_row(13, 1));
    if (failed()) return;
    // the programmed pages read back correct
    env.set_array_times(500, 1500, 2000);
    l.push_back(env.new_read(RING_HOST_RD, db, env.make_row(20, 0), 0, env.fw.cw_per_page));
    l.push_back(env.new_read(RING_HOST_RD, db, env.make_row(20, 1), 0, env.fw.cw_per_page));
    foreach (l[i]) env.submit(l[i]);
    wait_all(2_000_000);
  endtask

endclass
