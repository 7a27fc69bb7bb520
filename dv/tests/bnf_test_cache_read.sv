// cache_read: cache-read chains, sequential and random, and the ways a chain ends.
//
// Die scheduler, "Cache-read chaining" (C2 successor on the same plane, C3 opening as
// CACHE_FIRST, C4 CACHE_NEXT ... CACHE_LAST, C5 an aborted successor) and Channel sequencer,
// "Cache reads" (00h-30h then 31h; 31h alone for the read-ahead row; 00h-address-31h for another
// row; 3Fh last; data-out from the cache register after 05h-E0h). Pages are placed through the
// die model's backdoor; a blocker read keeps the die busy while a chain of reads to one plane
// queues behind it. Cases:
// - random: six pages of six plane-1 blocks: the die model sees 31h (first), 00h-address-31h
//   (random) and 3Fh;
// - broken by a program: a chain queued, then a program to the die, aged at once (AGE_LIMIT 1):
//   the chain ends with 3Fh before the program, and reads arriving while the program runs
//   suspend it (SCHED_CTRL susp_en): a chain broken by a suspend;
// - broken by an abort: two reads of a queued chain aborted while the chain runs; they
//   complete with ABORTED, the others with their data;
// - sequential, last: pages p .. p + 5 of one block: 31h (first), 31h (next) and 3Fh. Reads of
//   one block keep their order by the same-block rule, but a read behind a read waits only for
//   that read's issue (rule 3), so it is the chain successor of the read before it (C2).
// Every read's data is checked by the scoreboard; the PHY checker checks the cache-read
// command sequences and that each read's slots were reserved before the die's data reached
// them. At the end the buffer pool is full again.
class bnf_test_cache_read extends bnf_test_mp_base;

  localparam int CHAIN = 6;

  function new(bnf_env env);
    super.new("cache_read", env);
  endfunction

  // A chain of n reads on die k at rows[], behind a blocker read.
  task chain(int k, const ref int rows[$], input int blocker_row, ref bnf_desc rd[$]);
    bnf_desc d;
    d = env.new_read(RING_HOST_RD, k, blocker_row, 0, 2);
    env.submit(d);
    foreach (rows[i]) begin
      d = env.new_read(RING_HOST_RD, k, rows[i], 2 * (i % 4), 2);
      env.submit(d);
      rd.push_back(d);
    end
  endtask

  virtual task body();
    int k;
    int rows[$];
    int blk_row;
    int c0[4];
    bnf_desc rd[$];
    env.set_array_times(2000, 6000, 4000);
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = 3;
    init_env();
    if (failed()) return;
    k = NUM_DIES - 1;
    blk_row = env.make_row(30, 0);
    preload(k, blk_row);
    // Random, one plane (blocks 91, 93, ...: plane 1)
    rows.delete();
    for (int i = 0; i < CHAIN; i++) rows.push_back(env.make_row(91 + 2 * i, env.rng.range(0, 255)));
    foreach (rows[i]) preload(k, rows[i]);
    snap(k, c0);
    chain(k, rows, blk_row, rd);
    wait_all(2_000_000);
    if (failed()) return;
    expect_forms("random", k, c0, 1, 0, 1, 1);
    if (failed()) return;
    break_by_program(0);
    if (failed()) return;
    break_by_abort(NUM_DIES > 1 ? 1 : 0);
    if (failed()) return;
    // Sequential
    rows.delete();
    for (int i = 0; i < CHAIN; i++) rows.push_back(env.make_row(90, 10 + i));
    foreach (rows[i]) preload(k, rows[i]);
    snap(k, c0);
    chain(k, rows, blk_row, rd);
    wait_all(2_000_000);
    if (failed()) return;
    expect_forms("sequential", k, c0, 1, 1, 0, 1);
  endtask

  // Waits until die k's chain opened (its count of first 31h passes c).
  task wait_open(int k, int c);
    for (int n = 0; env.dies[k].n_cache_first == c && !failed(); n += 16) begin
      if (n >= 1_000_000) begin
        fail($sformatf("die %0d: no cache-read chain opened", k));
        return;
      end
      env.wait_cycles(16);
    end
  endtask

  function void snap(int k, ref int c[4]);
    c[0] = env.dies[k].n_cache_first;
    c[1] = env.dies[k].n_cache_next;
    c[2] = env.dies[k].n_cache_rand;
    c[3] = env.dies[k].n_cache_last;
  endfunction

  // At least f first, n next, r random and l last cache commands since the snapshot c.
  function void expect_forms(string what, int k, const ref int c[4], input int f, int n, int r,
                             int l);
    int g[4];
    snap(k, g);
    bnf_report::info(1, name, $sformatf(
                     "%s chain on die %0d: 31h first %0d, next %0d, random %0d, 3Fh %0d",
                     what,
                     k,
                     g[0] - c[0],
                     g[1] - c[1],
                     g[2] - c[2],
                     g[3] - c[3]
                     ));
    if (g[0] - c[0] < f || g[1] - c[1] < n || g[2] - c[2] < r || g[3] - c[3] < l)
      fail($sformatf("%s chain on die %0d: expected at least %0d/%0d/%0d/%0d", what, k, f, n, r, l
           ));
  endfunction

  task break_by_program(int k);
    int rows[$];
    int c0[4];
    int s0;
    int p0;
    bnf_desc rd[$];
    bnf_desc p;
    for (int i = 0; i < CHAIN; i++) rows.push_back(env.make_row(120 + 2 * i, 40 + i));
    foreach (rows[i]) preload(k, rows[i]);
    preload(k, env.make_row(30, 1));
    snap(k, c0);
    s0 = env.dies[k].n_suspends;
    p0 = env.dies[k].n_progs;
    env.fw.wr(R_AGE_LIMIT, 32'd1);
    chain(k, rows, env.make_row(30, 1), rd);
    wait_open(k, c0[0]);
    p = env.new_program(RING_HOST_WR, k, env.make_row(98, 0));
    env.submit(p);
    // More reads while the program runs: they suspend it.
    for (int n = 0; env.dies[k].n_progs == p0 && !failed(); n += 16) begin
      if (n >= 1_000_000) begin
        fail($sformatf("die %0d: the program did not start", k));
        return;
      end
      env.wait_cycles(16);
    end
    for (int i = 0; i < 3; i++) begin
      bnf_desc d;
      d = env.new_read(RING_HOST_RD, k, rows[i], 0, 2);
      env.submit(d);
    end
    wait_all(3_000_000);
    env.fw.wr(R_AGE_LIMIT, 32'd2048);
    if (failed()) return;
    expect_forms("program-broken", k, c0, 1, 0, 0, 1);
    if (env.dies[k].n_cache_last > c0[3]) env.cov.cg_cache_brk.sample(CB_PROGRAM);
    bnf_report::info(1, name, $sformatf(
                     "die %0d: %0d suspends after the chain", k, env.dies[k].n_suspends - s0));
    if (env.dies[k].n_suspends == s0)
      fail($sformatf("die %0d: the reads after the chain did not suspend the program", k));
    else env.cov.cg_cache_brk.sample(CB_SUSPEND);
  endtask

  task break_by_abort(int k);
    int rows[$];
    int c0[4];
    bnf_desc rd[$];
    bit found;
    for (int i = 0; i < CHAIN; i++) rows.push_back(env.make_row(140 + 2 * i, 60 + i));
    foreach (rows[i]) preload(k, rows[i]);
    preload(k, env.make_row(30, 2));
    snap(k, c0);
    chain(k, rows, env.make_row(30, 2), rd);
    wait_open(k, c0[0]);
    for (int i = 3; i < 5; i++) begin
      expect_loose(rd[i], ST_ABORTED);
      abort_cid(rd[i].cid, found);
      if (!found) fail($sformatf("abort of %s found no tag", rd[i].sprint()));
    end
    wait_all(3_000_000);
    if (failed()) return;
    expect_forms("abort-broken", k, c0, 1, 0, 0, 0);
    env.cov.cg_cache_brk.sample(CB_ABORT);
  endtask

endclass
