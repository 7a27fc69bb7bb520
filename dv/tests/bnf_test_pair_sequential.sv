// pair_sequential: sequential page pairs of one block pair each leave as one multi-plane
// program.
//
// Requirements: the die scheduler "pairs multi-plane operations"; Die scheduler, P1 to P4
// (partner in the head's window, opposite plane, same page, both staged) and P7 (the pairing
// hold while the partner stages), with rule 2 (page p + 1 of a block waits for page p). Pairing
// on with the reset hold (SCHED_CTRL pair_hold 16,384 cycles), host memory quick (latency 1 to
// 2 cycles, no backpressure), four codewords per page. Parts (+PART):
//   0: on die 0, pages 0 to 3 of blocks 40 (plane 0) and 41 (plane 1), each page submitted
//      plane after plane, all queued at once: page p + 1 of both blocks becomes eligible at
//      the done of page p's pair;
//   1: the control case: page 0 of four fresh block pairs (50/51 .. 56/57), submitted the
//      same way.
// Expected in each part: four multi-plane programs and no single-plane program on the die (the
// die model's counts of 10h confirms and of multi-plane programs), and every page read back
// with its data (scoreboard). Printed as "MEASURE pair_sequential_<seq|fresh> <mp> multi-plane
// <single> single-plane programs".
class bnf_test_pair_sequential extends bnf_test_sched_base;

  localparam int N_PAIRS = 4;

  function new(bnf_env env);
    super.new("pair_sequential", env);
  endfunction

  // The pairs of one part on die: pair i is page pg[i] of blocks blk[i] and blk[i] + 1.
  task one_part(string what, int die, int blk[N_PAIRS], int pg[N_PAIRS]);
    bnf_desc progs[$];
    int unsigned p0;
    int unsigned mp0;
    int n_mp;
    int n_single;
    p0  = env.dies[die].n_progs;
    mp0 = env.dies[die].n_mp_prog;
    for (int i = 0; i < N_PAIRS; i++) begin
      for (int pl = 0; pl < 2; pl++) begin
        bnf_desc d;
        d = env.new_program(RING_HOST_WR, die, env.make_row(blk[i] + pl, pg[i]));
        env.submit(d);
        progs.push_back(d);
      end
    end
    wait_all(2_000_000);
    if (failed()) return;
    n_mp = int'(env.dies[die].n_mp_prog - mp0);
    n_single = int'(env.dies[die].n_progs - p0) - n_mp;
    $display("MEASURE pair_sequential_%s %0d multi-plane %0d single-plane programs", what, n_mp,
             n_single);
    if (n_mp != N_PAIRS || n_single != 0)
      fail($sformatf(
           "%s pairs: %0d multi-plane and %0d single-plane programs of %0d page pairs %s;%s",
           what,
           n_mp,
           n_single,
           N_PAIRS,
           "(expected every pair as one multi-plane program)",
           start_story(
               die
           )
           ));
    foreach (progs[i])
      env.submit(env.new_read(RING_HOST_RD, die, int'(progs[i].row), 0, env.fw.cw_per_page));
    wait_all(2_000_000);
  endtask

  virtual task body();
    int blk[N_PAIRS];
    int pg [N_PAIRS];
    // Program time above the staging of a page pair at boot-2ch (four encodes of about 2,150
    // cycles per plane page), so that each next pair is staged by the done of the one before.
    env.set_array_times(500, (NUM_DIES >= 32) ? 1500 : 4000, 2000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 4;
    env.fw.mp_en = 1'b1;
    env.mem.ready_pct = 100;
    env.mem.r_gap_pct = 0;
    env.mem.b_gap_pct = 0;
    env.mem.rd_lat_min = 1;
    env.mem.rd_lat_max = 2;
    init_env();
    if (failed()) return;
    if (in_part(0)) begin
      for (int i = 0; i < N_PAIRS; i++) begin
        blk[i] = 40;
        pg[i]  = i;
      end
      one_part("seq", 0, blk, pg);
    end
    if (failed() || !in_part(1)) return;
    for (int i = 0; i < N_PAIRS; i++) begin
      blk[i] = 50 + 2 * i;
      pg[i]  = 0;
    end
    one_part("fresh", 0, blk, pg);
  endtask

endclass
