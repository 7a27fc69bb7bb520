// age_bg_read: an aged background read is not passed by the host reads that arrive after it.
//
// Requirements: "aging so that background work cannot starve", and the background ring's
// reads are background work; Die scheduler, rule 5 (host reads before background reads) and
// C2 (a background read as a chain successor). On one die, with pairing and suspend off and
// AGE_LIMIT 1 (64 core cycles), host reads of one codeword of block 10 (plane 0, pages in
// order, host-read ring) are kept three deep in the die's queue (three submitted and not
// started); after the third, one background read of block 21 (plane 1, background ring) is
// submitted and taken in, and the stream goes on for N_AFTER more host reads. Counted from
// the die model's start records: the host reads submitted after the background read was taken
// in that started before it. Parts (+PART):
//   0: chaining off; at most 1 (a decision in flight when the background read aged);
//   1: chaining on; at most 2 (the chain's read-ahead of its next page may already be on the
//      die when the background read is due, and the chain ends with that read: 3Fh).
// More fails the test. The pages are placed through the die models' backdoor; every read's
// data is checked by the scoreboard. Printed as "MEASURE age_bg_read_<off|chain>_passed_by
// <n> of <N_AFTER> (bound <b>)".
class bnf_test_age_bg_read extends bnf_test_sched_base;

  localparam int N_BEFORE = 3;
  localparam int N_AFTER = 9;
  localparam int DEPTH = 3;

  function new(bnf_env env);
    super.new("age_bg_read", env);
  endfunction

  virtual task body();
    env.set_array_times(500, 2000, 2000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 2;
    env.fw.mp_en = 1'b0;
    env.fw.susp_en = 1'b0;
    env.fw.cache_en = (part == 1);
    env.mem.ready_pct = 100;
    init_env();
    if (failed()) return;
    start_mon();
    env.fw.wr(R_AGE_LIMIT, 1);
    if (in_part(0)) begin
      if (part < 0) begin
        env.fw.cache_en = 1'b0;
        env.fw.wr(R_SCHED_CTRL, {env.fw.pair_hold[15:0], 16'h0000});
      end
      one_run(1'b0, 0);
    end
    if (failed() || !in_part(1)) return;
    if (part < 0) begin
      env.fw.cache_en = 1'b1;
      env.fw.wr(R_SCHED_CTRL, {env.fw.pair_hold[15:0], 16'h0002});
    end
    one_run(1'b1, 1);
  endtask

  // One stream on die 0; k selects the pages (block 10 + 4k, block 21 + 4k).
  task one_run(bit chain, int k);
    bnf_desc all[$];
    bnf_desc late[$];
    bnf_desc bg;
    realtime tf;
    int die;
    int n;
    int bound;
    int pg;
    int hblk;
    int bblk;
    string mode;
    string onoff;
    mode  = "off";
    onoff = "off";
    if (chain) begin
      mode  = "chain";
      onoff = "on";
    end
    die   = 0;
    bound = chain ? 2 : 1;
    hblk  = 10 + 4 * k;
    bblk  = 21 + 4 * k;
    for (int i = 0; i < N_BEFORE + N_AFTER; i++) preload(die, env.make_row(hblk, i));
    preload(die, env.make_row(bblk, 0));
    pg = 0;
    while (pg < N_BEFORE + N_AFTER) begin
      if (failed()) return;
      if (n_not_started(all) < DEPTH) begin
        bnf_desc r;
        r = env.new_read(RING_HOST_RD, die, env.make_row(hblk, pg), 0, 1);
        env.submit(r);
        all.push_back(r);
        if (pg >= N_BEFORE) late.push_back(r);
        pg++;
        if (pg == N_BEFORE) begin
          bg = env.new_read(RING_BG, die, env.make_row(bblk, 0), 0, 1);
          submit_taken(bg, tf);
          if (failed()) return;
        end
      end else begin
        env.wait_cycles(16);
      end
    end
    wait_all(2_000_000);
    if (failed()) return;
    if (start_idx(bg) < 0) begin
      fail("the background read never started on its die");
      return;
    end
    n = n_started_before(late, bg);
    $display("MEASURE age_bg_read_%s_passed_by %0d of %0d (bound %0d)", mode, n, N_AFTER, bound);
    if (n > bound)
      fail($sformatf(
           "chaining %s: %0d of the %0d host reads taken in after the background read %s %0d);%s",
           onoff,
           n,
           N_AFTER,
           "started before it (at most",
           bound,
           start_story(
               die, tf
           )
           ));
  endtask

endclass
