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
// operation, and after the resume waits only for that one). Printed as "MEASURE
// suspend_bound_max_pe_per_read <n> target <= 1". Every completion is checked by the
// scoreboard and every page programmed by the stream reads back correct at the end.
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
                0, 3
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
             "%s waited behind %0d programs or erases (fetch %0t, completion %0t)",
             reads[i].sprint(),
             n,
             tf,
             tc
             ));
    end
    $display("MEASURE suspend_bound_max_pe_per_read %0d target <= 1", worst);
    bnf_report::info(1, name, $sformatf(
                     "%0d reads, %0d programs and erases; %0d reads saw none end, %0d saw one",
                     reads.size(),
                     n_pe,
                     n_zero,
                     n_hit
                     ));
    // every page programmed by the stream reads back correct
    l.delete();
    env.set_array_times(500, 1500, 2000);
    foreach (progs[i])
      l.push_back(env.new_read(RING_HOST_RD, progs[i].die, int'(progs[i].row), 0, 2));
    foreach (l[i]) env.submit(l[i]);
    wait_all(4_000_000);
  endtask

endclass
