// suspend_bound: no read waits behind more than one program or erase.
//
// Four dies (two per channel on the first two channels; at boot-2ch, with its 8 tags, one die
// per channel) hold programmed pages in block 10. Then a stream runs on the same dies: per die
// a queue of programs (block 20) and erases (blocks 30 and up) is kept two deep, while host and
// background reads of block
// 10 arrive at random times, with a short AGE_LIMIT so that queued programs and erases pass
// the reads. For every read, the programs and erases that ended on its die
// between its descriptor fetch (the AXI beat that completes it) and the write of its
// completion entry are counted from the die model's records; a read with more than one fails
// the test (the requirements: a read suspends the program or erase it meets, at most once per
// operation, and after the resume waits only for that one).
// Then reads queued behind a program of their own block (Die scheduler, "Reads behind a
// program or erase of their block"), die by die at boot-2ch (8 tags), on every die at once at
// enterprise-8ch:
//   A: on an idle die, a program, a read of its page once the program is fetched, and an
//      erase of another block once the read is fetched, while the program is still staging;
//   B: on a die busy with a long erase, a program of another block, then a program and a read
//      of its page (the read's program is behind the other program in the write queue);
//   C: on an idle die, a multi-plane pair of programs (blocks 2b and 2b + 1, one page), a read
//      of each page, then an erase of another block; the programs must leave as one multi-plane
//      program (the die model's count), so that each read waits for that one operation; the
//      reads, released by its done, pair only when the pairing walk finds them in time (P1,
//      P3), and the multi-plane reads are reported, not required.
// For these reads the read's own program counts only when no other program or erase was on
// the die at its fetch (the die model's state then): the count is the ends in the window less
// one when the die was busy with another program or erase. Each case checks that premise.
// Printed, over all reads, as "MEASURE suspend_bound_max_pe_per_read <n> target <= 1". Every
// completion is checked by the scoreboard and every page programmed by the stream reads back
// correct at the end. At boot-2ch a page is four codewords, so that two staged programs fit in
// the write pool (case B).
class bnf_test_suspend_bound extends bnf_test_suspend_base;

  function new(bnf_env env);
    super.new("suspend_bound", env);
  endfunction

  virtual task body();
    int dies[$];
    bnf_desc l[$];
    bnf_desc reads[$];
    realtime t_sub[$];
    bnf_desc progs[$];
    bnf_desc pe_q[4][$];
    int next_pg[4];
    int next_blk[4];
    int n_reads;
    int n_pe;
    int worst;
    int n_hit;
    int n_zero;
    int unsigned cyc;
    env.set_array_times(500, 1500, 2000);
    env.fw.cw_per_page = (BUF_SLOTS >= 64) ? 8 : 4;
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = 3;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.record_writes = 1'b1;
    init_env();
    if (failed()) return;
    start_mon();
    // commands outstanding stay below the tag count, so that a fetched read never waits for a tag
    if (NUM_DIES >= 8) dies = '{0, 1, DIES_PER_CH, DIES_PER_CH + 1};
    else dies = '{0, DIES_PER_CH};
    foreach (dies[i]) begin
      for (int pg = 0; pg < 2; pg++)
      l.push_back(env.new_program(RING_HOST_WR, dies[i], env.make_row(10, pg)));
      next_pg[i]  = 0;
      next_blk[i] = 30;
    end
    foreach (l[i]) env.submit(l[i]);
    wait_all(2_000_000);
    if (failed()) return;
    l.delete();
    env.set_array_times(500, 4000, 5000);
    // a short age limit (16 x 64 cycles): queued programs and erases soon pass the reads
    // (Die scheduler, rule 5), so the bound rests on the suspend alone
    env.fw.wr(R_AGE_LIMIT, plusarg_int("AGE_LIMIT", 16));
    n_reads = plusarg_int("READS", (NUM_DIES >= 32) ? 40 : 32);
    n_pe = 0;
    cyc = 0;
    // the stream: keep two programs or erases queued per die; a read every 200 to 1,500 cycles
    for (int k = 0; k < n_reads; k++) begin
      int wait_n;
      foreach (dies[i]) begin
        for (int j = pe_q[i].size() - 1; j >= 0; j--)
        if (env.completed.exists(int'(pe_q[i][j].cid))) pe_q[i].delete(j);
        while (pe_q[i].size() < 2 && k < n_reads - 4) begin
          bnf_desc d;
          if (env.rng.chance(60)) begin
            d = env.new_program(
                (NUM_TAGS >= 64 && env.rng.chance(
                    50
                )) ? RING_BG : RING_HOST_WR,
                dies[i],
                env.make_row(
                    20, next_pg[i])
            );
            next_pg[i]++;
            progs.push_back(d);
          end else begin
            d = env.new_erase(RING_MAINT, dies[i], env.make_row(next_blk[i], 0));
            next_blk[i]++;
          end
          env.submit(d);
          pe_q[i].push_back(d);
          n_pe++;
        end
      end
      wait_n = env.rng.range(200, 1500);
      env.wait_cycles(wait_n);
      while (env.sb.pend.size() >= NUM_TAGS - 1) env.wait_cycles(16);
      begin
        int i;
        bnf_desc r;
        i = env.rng.range(0, dies.size() - 1);
        r = env.new_read(
            env.rng.chance(
                70
            ) ? RING_HOST_RD : RING_BG,
            dies[i],
            env.make_row(
                10, env.rng.range(0, 1)
            ),
            2 * env.rng.range(
                0, env.fw.cw_per_page / 2 - 1
            ),
            2
        );
        t_sub.push_back($realtime);
        env.submit(r);
        reads.push_back(r);
      end
      if (failed()) return;
    end
    wait_all(4_000_000);
    if (failed()) return;
    // the bound, per read
    worst  = 0;
    n_hit  = 0;
    n_zero = 0;
    foreach (reads[i]) begin
      realtime tf;
      realtime tc;
      int n;
      tf = fetch_time(reads[i], t_sub[i]);
      tc = cpl_time(reads[i], t_sub[i]);
      if (tf == 0 || tc == 0) begin
        fail($sformatf(
             "%s: fetch (%0t) or completion write (%0t) not seen", reads[i].sprint(), tf, tc));
        return;
      end
      n = pe_ends(reads[i].die, tf, tc);
      if (n > worst) worst = n;
      if (n == 1) n_hit++;
      if (n == 0) n_zero++;
      if (n > 1)
        fail($sformatf(
             "%s waited behind %0d programs or erases (fetch %0t, completion %0t); die:%s",
             reads[i].sprint(),
             n,
             tf,
             tc,
             die_story(
                 reads[i].die, tf - 60_000, tc
             )
             ));
    end
    bnf_report::info(1, name, $sformatf(
                     "%0d reads, %0d programs and erases; %0d reads saw none end, %0d saw one",
                     reads.size(),
                     n_pe,
                     n_zero,
                     n_hit
                     ));
    // reads behind a program of their own block
    env.set_array_times(500, 4000, 5000);
    dep_cases(worst);
    if (failed()) return;
    $display("MEASURE suspend_bound_max_pe_per_read %0d target <= 1", worst);
    // every page programmed by the stream reads back correct
    l.delete();
    env.set_array_times(500, 1500, 2000);
    foreach (progs[i])
      l.push_back(env.new_read(RING_HOST_RD, progs[i].die, int'(progs[i].row), 0, 2));
    foreach (l[i]) env.submit(l[i]);
    wait_all(4_000_000);
  endtask

  // Erase time of case B (PHY clocks): long enough to stage both programs behind it (four
  // codewords each at boot-2ch, about 2,150 core cycles per encode).
  localparam int T_BERS_B = 12000;

  // reads behind a program of their own block: the read, its submission time, whether the die
  // was to be busy with another program or erase at its fetch, and its case
  bnf_desc dep_rd[$];
  realtime dep_t0[$];
  bit dep_busy[$];
  string dep_case[$];
  int dep_blk;

  // Submits d and waits until its descriptor has been fetched; returns the fetch time.
  task submit_fetched(bnf_desc d, output realtime tf);
    realtime t0;
    int unsigned n;
    t0 = $realtime;
    env.submit(d);
    tf = 0;
    n  = 0;
    while (tf == 0 && n < 100_000) begin
      env.wait_cycles(2);
      n += 2;
      tf = fetch_time(d, t0);
    end
    if (tf == 0) fail($sformatf("%s: descriptor not fetched", d.sprint()));
  endtask

  // Submits read r (behind a program of its block) and records it; at its fetch the die must
  // be busy with another program or erase exactly when busy is set.
  task submit_dep_read(bnf_desc r, bit busy, string tag);
    realtime tf;
    bnf_die_state_e st;
    bit pe;
    dep_t0.push_back($realtime);
    submit_fetched(r, tf);
    st = env.dies[r.die].state();
    pe = (st == DS_PROGRAM || st == DS_ERASE || st == DS_SUSPENDING || st == DS_SUSPENDED);
    if (pe != busy)
      fail(
          $sformatf(
          "case %s: %s fetched with its die in state %s (set-up broken)", tag, r.sprint(), st.name()
          ));
    dep_rd.push_back(r);
    dep_busy.push_back(busy);
    dep_case.push_back(tag);
  endtask

  // Case A on the dies of g: the programs stage while the reads and then the erases arrive.
  task case_a(int g[$]);
    bnf_desc p  [$];
    realtime tf;
    foreach (g[i]) begin
      p.push_back(env.new_program(RING_HOST_WR, g[i], env.make_row(dep_blk, 0)));
      submit_fetched(p[i], tf);
    end
    foreach (g[i])
      submit_dep_read(env.new_read(RING_HOST_RD, g[i], int'(p[i].row), 0, 2), 1'b0, "A");
    foreach (g[i]) env.submit(env.new_erase(RING_MAINT, g[i], env.make_row(dep_blk + 1, 0)));
  endtask

  // Case B on the dies of g (each busy with a long erase): a program of another block, then the
  // read's program and the read.
  task case_b(int g[$]);
    bnf_desc p  [$];
    realtime tf;
    // another page than the read's program: the two must not pair
    foreach (g[i])
      submit_fetched(env.new_program(RING_HOST_WR, g[i], env.make_row(dep_blk + 2, 1)), tf);
    foreach (g[i]) begin
      p.push_back(env.new_program(RING_HOST_WR, g[i], env.make_row(dep_blk + 3, 0)));
      submit_fetched(p[i], tf);
    end
    foreach (g[i]) submit_dep_read(env.new_read(RING_BG, g[i], int'(p[i].row), 2, 2), 1'b1, "B");
  endtask

  // Case C on the dies of g: a plane pair of programs and a read of each, then an erase.
  task case_c(int g[$]);
    bnf_desc p0 [$];
    bnf_desc p1 [$];
    realtime tf;
    foreach (g[i]) begin
      p0.push_back(env.new_program(RING_HOST_WR, g[i], env.make_row(dep_blk + 4, 0)));
      submit_fetched(p0[i], tf);
    end
    foreach (g[i]) begin
      p1.push_back(env.new_program(RING_HOST_WR, g[i], env.make_row(dep_blk + 5, 0)));
      submit_fetched(p1[i], tf);
    end
    foreach (g[i])
      submit_dep_read(env.new_read(RING_HOST_RD, g[i], int'(p0[i].row), 0, 2), 1'b0, "C");
    foreach (g[i])
      submit_dep_read(env.new_read(RING_HOST_RD, g[i], int'(p1[i].row), 0, 2), 1'b0, "C");
    foreach (g[i]) env.submit(env.new_erase(RING_MAINT, g[i], env.make_row(dep_blk + 6, 0)));
  endtask

  // Runs the three cases on groups of dies (one die at a time when tags are few) and counts,
  // for each read, the programs and erases it waited behind; the worst goes into worst.
  task dep_cases(inout int worst);
    int dies[$];
    int groups[$][$];
    int unsigned mp_prog0[int];
    int unsigned mp_read0[int];
    int unsigned n_mp_prog[int];
    int unsigned n_mp_read[int];
    int unsigned n_mpr;
    if (NUM_DIES >= 8) dies = '{0, 1, DIES_PER_CH, DIES_PER_CH + 1};
    else dies = '{0, DIES_PER_CH};
    if (NUM_TAGS >= 32) groups.push_back(dies);
    else foreach (dies[i]) groups.push_back('{dies[i]});
    dep_blk = 200;
    // the reset age limit: an aged write head takes no pairing hold (Die scheduler, P7), and the
    // pair of case C stages one program after the other; the cases do not rest on aging
    env.fw.wr(R_AGE_LIMIT, 2048);
    foreach (groups[g]) begin
      bit ok;
      case_a(groups[g]);
      if (failed()) return;
      wait_all(2_000_000);
      if (failed()) return;
      env.set_array_times(500, 4000, T_BERS_B);
      foreach (groups[g][i]) begin
        bnf_desc d;
        start_pe(1'b1, groups[g][i], env.make_row(dep_blk + 7, 0), d, ok);
        if (!ok) return;
      end
      env.set_array_times(500, 4000, 5000);
      case_b(groups[g]);
      if (failed()) return;
      wait_all(2_000_000);
      if (failed()) return;
      foreach (groups[g][i]) begin
        mp_prog0[groups[g][i]] = env.dies[groups[g][i]].n_mp_prog;
        mp_read0[groups[g][i]] = env.dies[groups[g][i]].n_mp_read;
      end
      case_c(groups[g]);
      if (failed()) return;
      wait_all(2_000_000);
      if (failed()) return;
      foreach (groups[g][i]) begin
        int d;
        d = groups[g][i];
        n_mp_prog[d] = env.dies[d].n_mp_prog - mp_prog0[d];
        n_mp_read[d] = env.dies[d].n_mp_read - mp_read0[d];
      end
      dep_blk += 8;
    end
    foreach (dep_rd[i]) begin
      realtime tf;
      realtime tc;
      int n;
      tf = fetch_time(dep_rd[i], dep_t0[i]);
      tc = cpl_time(dep_rd[i], dep_t0[i]);
      if (tf == 0 || tc == 0) begin
        fail($sformatf(
             "%s: fetch (%0t) or completion write (%0t) not seen", dep_rd[i].sprint(), tf, tc));
        return;
      end
      n = pe_ends(dep_rd[i].die, tf, tc) - (dep_busy[i] ? 1 : 0);
      if (n > worst) worst = n;
      if (n > 1)
        fail($sformatf(
             "case %s: %s waited behind %0d programs or erases besides its own block's; die:%s",
             dep_case[i],
             dep_rd[i].sprint(),
             n,
             die_story(
                 dep_rd[i].die, tf - 60_000, tc
             )
             ));
    end
    // case C: each pair of programs left as one multi-plane program
    n_mpr = 0;
    foreach (n_mp_prog[d]) begin
      n_mpr += n_mp_read[d];
      if (n_mp_prog[d] != 1)
        fail($sformatf("case C on die %0d: %0d multi-plane programs, expected one", d, n_mp_prog[d]
             ));
    end
    bnf_report::info(1, name, $sformatf(
                     "%0d reads behind a program of their block (cases A, B, C); %0d %s",
                     dep_rd.size(),
                     n_mpr,
                     "multi-plane reads in case C"
                     ));
  endtask

endclass
