// rdfirst_bound: after a suspended program ends, a stream of reads does not hold the die's next
// program or erase back without bound.
//
// Requirements: the die scheduler "arbitrates reads first, with aging so that background work
// cannot starve"; Die scheduler, rule 5 (an aged write or erase head goes before the commands
// of its die accepted after it, at most one of them decided before it), S9 (when a suspended
// program or erase ends, the reads that were waiting for its die go before any program or
// erase). One die, suspend on, pairing and chaining off, AGE_LIMIT 1 (64 core cycles, so that
// every queued program and erase is aged), SUSP_LIMIT SUSP_READS reads. A program P1 of block
// 20 + 8k is started on die 0; a second operation W of the die is then submitted and taken in
// (part 0: a program of block 22 + 8k; part 1: an erase of block 23 + 8k); then host reads of
// one codeword, each of a block of its own (preloaded pages), are kept DEPTH queued (submitted
// and not started on the die) for a stream of 16 reads (+READS). The first read suspends P1,
// the die serves SUSP_READS reads, resumes P1 and P1 ends with DEPTH reads waiting (no read
// starts while P1 runs again, and none is submitted from P1's resume until a read has started
// after P1's end, so the reads waiting at its end are exactly the ones taken in before it). W
// is taken in more than 50 us before that end, several times its staging (two codewords, under
// 10 us at boot-2ch), so it is an eligible head when P1 ends. Checked, from the die model's
// records and the descriptor fetch times (AXI R beats):
//   - the case was built: P1 was suspended, resumed and ended; W was taken in before P1's end
//     and had not started; at least one read was taken in and not started at P1's end;
//   - every read waiting at P1's end starts on the die before W (S9);
//   - of the reads submitted after P1's end (after a read started following it: the scheduler
//     had then taken P1's done), at most RULE5_BOUND start before W (rule 5's bound, chaining
//     off: one decision in flight when the reads-first state ended);
//   - every completion's status and data by the scoreboard, and at the end a read of P1's page
//     (and W's, for a program) checked against the reference model.
// A run that does not end fails on the cycle watchdog (+WATCHDOG in the make rule). Printed as
// "MEASURE rdfirst_bound_<program|erase>_passed_by <n> of <m> (bound 1)". Parts (+PART): 0 a
// program waits, 1 an erase waits.
class bnf_test_rdfirst_bound extends bnf_test_sched_base;

  localparam int DEPTH = 3;
  localparam int SUSP_READS = 4;
  localparam int RULE5_BOUND = 1;
  // Array times, PHY cycles: a page read of one codeword takes about 1,600 PHY cycles with its
  // data-out, so P1 (T_PE) outlasts the intake of the reads queued while it runs again and
  // the staging of W.
  localparam int T_R = 500;
  localparam int T_PE = 4000;

  function new(bnf_env env);
    super.new("rdfirst_bound", env);
  endfunction

  virtual task body();
    env.set_array_times(T_R, 1500, 2000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 2;
    env.fw.mp_en = 1'b0;
    env.fw.cache_en = 1'b0;
    env.fw.susp_en = 1'b1;
    env.mem.set_fixed_timing(1, 2);
    init_env();
    if (failed()) return;
    start_mon();
    env.fw.wr(R_AGE_LIMIT, 1);
    set_susp_limit(SUSP_READS, 1024);
    if (in_part(0)) begin
      one_run(1'b0, 0);
      if (failed()) return;
    end
    if (in_part(1)) one_run(1'b1, 1);
  endtask

  // Time of the end of the first program or erase of die that ended after t0; 0 when none.
  function realtime first_end(int die, realtime t0);
    foreach (env.dies[die].pe_end_t[i])
    if (env.dies[die].pe_end_t[i] > t0) return env.dies[die].pe_end_t[i];
    return 0;
  endfunction

  // Start time of d's array operation (at or after t0); 0 when it has not started.
  function realtime start_time(bnf_desc d, realtime t0);
    int k;
    k = start_idx(d, t0);
    if (k < 0) return 0;
    return env.dies[d.die].op_start_t[k];
  endfunction

  // One run on die 0; erase_w selects the waiting operation, k the blocks.
  task one_run(bit erase_w, int k);
    bnf_desc p1;
    bnf_desc w;
    bnf_desc reads[$];
    realtime t_sub[$];
    bnf_desc queued[$];
    bnf_desc later[$];
    realtime t0;
    realtime tf_w;
    realtime t_p1;
    realtime t_end;
    realtime t_held;
    realtime t_res;
    realtime t_w;
    realtime t_first;
    bnf_desc chk[$];
    string what;
    int die;
    int n_reads;
    int rblk;
    int n_pass;
    bit ok;
    what = erase_w ? "erase" : "program";
    die = 0;
    n_reads = plusarg_int("READS", 16);
    rblk = 100 + 64 * k;
    for (int i = 0; i < n_reads; i++) preload(die, env.make_row(rblk + i, 0));
    env.set_array_times(T_R, T_PE, T_PE);
    t0 = $realtime;
    start_pe(1'b0, die, env.make_row(20 + 8 * k, 0), p1, ok);
    if (!ok) return;
    t_p1 = $realtime;
    if (erase_w) w = env.new_erase(RING_MAINT, die, env.make_row(23 + 8 * k, 0));
    else w = env.new_program(RING_HOST_WR, die, env.make_row(22 + 8 * k, 0));
    submit_taken(w, tf_w);
    if (failed()) return;
    // the stream: DEPTH reads submitted and not started; none submitted from P1's resume until
    // a read has started after P1's end
    t_end   = 0;
    t_first = 0;
    while (reads.size() < n_reads) begin
      bit hold;
      if (failed()) return;
      if (t_end == 0) t_end = first_end(die, t_p1);
      if (t_end != 0 && t_first == 0)
        foreach (reads[i]) begin
          realtime ts;
          ts = start_time(reads[i], t_end);
          if (ts != 0 && (t_first == 0 || ts < t_first)) t_first = ts;
        end
      hold = (resumes_after(die, t_p1) != 0 && t_first == 0);
      if (!hold && n_not_started(reads, t0) < DEPTH && env.sb.pend.size() < NUM_TAGS - 1) begin
        bnf_desc r;
        r = env.new_read(RING_HOST_RD, die, env.make_row(rblk + reads.size(), 0), 0, 1);
        t_sub.push_back($realtime);
        env.submit(r);
        reads.push_back(r);
      end else begin
        env.wait_cycles(16);
      end
    end
    wait_all(2_000_000);
    if (failed()) return;
    // the case: P1 suspended, resumed and ended; W taken in and waiting at P1's end
    t_end  = first_end(die, t_p1);
    t_held = 0;
    foreach (env.dies[die].susp_held_t[i])
      if (t_held == 0 && env.dies[die].susp_held_t[i] > t_p1) t_held = env.dies[die].susp_held_t[i];
    t_res = 0;
    foreach (env.dies[die].resume_t[i])
      if (t_res == 0 && env.dies[die].resume_t[i] > t_held) t_res = env.dies[die].resume_t[i];
    t_w = start_time(w, t_p1);
    if (t_end == 0 || t_held == 0 || t_held > t_end || t_res == 0 || t_res > t_end) begin
      fail($sformatf(
           "%s waits: the first program was not suspended, resumed and ended (set-up broken);%s",
           what,
           die_story(
               die, t_p1, $realtime
           )
           ));
      return;
    end
    if (t_w == 0 || t_w < t_end || tf_w + TAKE_CYCLES * CLK_PERIOD_NS > t_end) begin
      fail($sformatf(
           "%s waits: %s taken in at %0.1f us, started at %0.1f us, the first program ended at %s",
           what,
           w.sprint(),
           (tf_w + TAKE_CYCLES * CLK_PERIOD_NS) / 1000.0,
           t_w / 1000.0,
           $sformatf(
               "%0.1f us (set-up broken)", t_end / 1000.0
           )
           ));
      return;
    end
    // the reads waiting at P1's end, and those submitted after it
    foreach (reads[i]) begin
      realtime tf;
      realtime ts;
      tf = fetch_time(reads[i], t_sub[i]);
      ts = start_time(reads[i], t0);
      if (tf == 0 || ts == 0) begin
        fail($sformatf("%s: fetch (%0t) or start (%0t) not seen", reads[i].sprint(), tf, ts));
        return;
      end
      if (ts < t_end) continue;
      if (tf + TAKE_CYCLES * CLK_PERIOD_NS < t_end) queued.push_back(reads[i]);
      else if (t_sub[i] > t_first) later.push_back(reads[i]);
      else begin
        fail($sformatf(
             "%s waits: %s submitted at %0.1f us, fetched at %0.1f us, %s %0.1f us (set-up broken)",
             what,
             reads[i].sprint(),
             t_sub[i] / 1000.0,
             tf / 1000.0,
             "neither taken in before nor submitted after the first program's end at",
             t_end / 1000.0
             ));
        return;
      end
    end
    if (queued.size() == 0) begin
      fail($sformatf(
           "%s waits: no read was waiting when the first program ended (set-up broken);%s",
           what,
           start_story(
               die, t_p1
           )
           ));
      return;
    end
    bnf_report::info(1, name, $sformatf(
                     "%s waits: P1 suspended at %0.1f us, resumed at %0.1f us, %s %0.1f us; %0d %s",
                     what,
                     t_held / 1000.0,
                     t_res / 1000.0,
                     "ended at",
                     t_end / 1000.0,
                     queued.size(),
                     $sformatf(
                         "reads waiting then, %0d submitted after it; W started at %0.1f us",
                         later.size(),
                         t_w / 1000.0
                     )
                     ));
    // every read waiting at P1's end goes before W
    foreach (queued[i])
      if (start_time(queued[i], t0) > t_w)
        fail($sformatf(
             "%s waits: %s, waiting when the suspended program ended, started after the %s;%s",
             what,
             queued[i].sprint(),
             what,
             start_story(
                 die, t0
             )
             ));
    // W starts within the bound of rule 5 after them
    n_pass = n_started_before(later, w, t0);
    $display("MEASURE rdfirst_bound_%s_passed_by %0d of %0d (bound %0d)", what, n_pass,
             later.size(), RULE5_BOUND);
    if (n_pass > RULE5_BOUND)
      fail($sformatf(
           "%s waits: %0d of the %0d reads submitted after the suspended program ended %s %0d);%s",
           what,
           n_pass,
           later.size(),
           "started before the aged waiting operation (at most",
           RULE5_BOUND,
           $sformatf(
               "%s; suspended program:%s", start_story(die, t0), die_story(die, t0, t_end)
           )
           ));
    if (later.size() <= RULE5_BOUND)
      fail($sformatf(
           "%s waits: only %0d reads submitted after the first program's end (set-up broken)",
           what,
           later.size()
           ));
    if (failed()) return;
    // the programmed pages read back as the reference model wrote them
    chk.push_back(env.new_read(RING_HOST_RD, die, int'(p1.row), 0, 2));
    if (!erase_w) chk.push_back(env.new_read(RING_HOST_RD, die, int'(w.row), 0, 2));
    foreach (chk[i]) env.submit(chk[i]);
    wait_all(1_000_000);
  endtask

endclass
