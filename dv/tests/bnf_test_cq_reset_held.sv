// cq_reset_held: completions held while the completion ring is too small, then the ring set up
// again by the driver: every held entry carries the phase of the tail it is written at.
//
// Rules (Queue manager, "Completion writer"): a ring size below 2 holds every entry; a size of 0
// resets tail and phase; the phase starts at 1 and inverts when the tail wraps to 0. The
// Interfaces page: the phase bit tells firmware new entries from old ones.
// A ring of 8 entries takes 11 completions (tail 3, phase 0). CQ_SIZE is then set to 1, and
// three host reads, a program and an erase run to their ends on the dies with no entry written.
// The ring is then set up as the driver's bnf_cq_setup does (cleared ring of 8 entries: CQ_SIZE
// 0, CQ_HEAD 0, CQ_BASE, CMPL_COAL, CQ_SIZE 8): CQ_TAIL must read tail 0, phase 1; the five held
// entries must land at entries 0 to 4 with phase 1 each; the firmware, polling phase bits, must
// see all five, each matched by the scoreboard against the reference model's prediction (status,
// data, page images). Then the ring must go on: eleven more commands wrap it again, and CQ_TAIL
// must read the tail and phase of sixteen entries written since the set-up (tail 0, phase 1).
class bnf_test_cq_reset_held extends bnf_test_base;

  localparam int CQ_ENTRIES = 8;
  localparam int N_BEFORE = 11;
  localparam int N_HELD = 5;
  localparam int N_AFTER = 11;

  int row_rd;

  function new(bnf_env env);
    super.new("cq_reset_held", env);
  endfunction

  // CQ_TAIL against the tail and phase after k entries written since the ring's (re)start,
  // with no entry counted lost: the phase starts at 1 and inverts at every wrap to 0.
  task check_tail(string when, int k);
    logic [31:0] v;
    int tail;
    bit phase;
    tail  = k % CQ_ENTRIES;
    phase = ((k / CQ_ENTRIES) % 2) == 0;
    env.fw.rd(R_CQ_TAIL, v);
    if (int'(v[15:0]) != tail || v[16] !== phase || v[31:17] != 0)
      fail($sformatf(
           "%s: CQ_TAIL %08h, expected tail %0d, phase %0b, none lost", when, v, tail, phase));
  endtask

  // n host reads of one codeword of the test's page on die 0, each waited for.
  task run_reads(int n);
    for (int i = 0; i < n && !failed(); i++)
      run_one(env.new_read(RING_HOST_RD, 0, row_rd, i % 2, 1), 400_000);
  endtask

  // The driver's completion-ring set-up (bnf_cq_setup) with the polling stopped meanwhile.
  task cq_setup();
    env.fw.paused = 1'b1;
    env.wait_cycles(2 * env.fw.poll_interval);
    env.mem.fill(env.fw.cq_base, 16 * CQ_ENTRIES, 8'h00);
    env.fw.wr(R_CQ_SIZE, 32'd0);
    env.fw.wr(R_CQ_HEAD, 32'd0);
    env.fw.wr(R_CQ_BASE_LO, env.fw.cq_base[31:0]);
    env.fw.wr(R_CQ_BASE_HI, env.fw.cq_base[63:32]);
    env.fw.wr(R_CMPL_COAL, {env.fw.coal_timeout[15:0], 8'd0, env.fw.coal_count[7:0]});
    env.fw.wr(R_CQ_SIZE, CQ_ENTRIES);
    env.fw.cq_size  = CQ_ENTRIES;
    env.fw.cq_head  = 0;
    env.fw.cq_phase = 1'b1;
    env.fw.paused   = 1'b0;
  endtask

  virtual task body();
    bnf_desc held[$];
    bnf_desc d;
    int n_cpl0;
    int rd0;
    int pe0[NUM_DIES];
    int die_pg;
    int die_er;
    bit done;
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    env.mem.wr_lat_min = 4;
    env.mem.wr_lat_max = 30;
    env.fw.cq_size = CQ_ENTRIES;
    env.fw.cw_per_page = 2;
    init_env();
    if (failed()) return;
    die_pg = 1;
    die_er = NUM_DIES - 1;
    row_rd = env.make_row(44, 2);
    // N_BEFORE completions: the page the reads read, then reads of it.
    run_one(env.new_program(RING_HOST_WR, 0, row_rd));
    run_reads(N_BEFORE - 1);
    if (failed()) return;
    check_tail("after 11 completions in a ring of 8", N_BEFORE);
    // Held: a ring size of 1.
    env.fw.wr(R_CQ_SIZE, 32'd1);
    n_cpl0 = env.sb.n_cpl;
    rd0 = env.dies[0].n_reads;
    foreach (pe0[i]) pe0[i] = env.dies[i].pe_end_t.size();
    for (int i = 0; i < 3; i++) held.push_back(env.new_read(RING_HOST_RD, 0, row_rd, i % 2, 1));
    held.push_back(env.new_program(RING_HOST_WR, die_pg, env.make_row(46, 0)));
    held.push_back(env.new_erase(RING_MAINT, die_er, env.make_row(52, 0)));
    foreach (held[i]) env.submit(held[i]);
    // Every held command runs to its end on its die: three array reads on die 0 (page or cache
    // reads), the program
    // and the erase ended; then time for the reads' data-out, decode and host writes.
    done = 1'b0;
    for (int n = 0; n < 400_000 && !done; n += 64) begin
      env.wait_cycles(64);
      done = env.dies[0].n_reads >= rd0 + 3 &&
          env.dies[die_pg].pe_end_t.size() > pe0[die_pg] &&
          env.dies[die_er].pe_end_t.size() > pe0[die_er];
    end
    if (!done) begin
      fail($sformatf(
           "%s: %0d array reads on die 0, %0d program and %0d erase ends",
           "the held commands did not run to their ends within 400,000 cycles",
           env.dies[0].n_reads - rd0,
           env.dies[die_pg].pe_end_t.size() - pe0[die_pg],
           env.dies[die_er].pe_end_t.size() - pe0[die_er]
           ));
      return;
    end
    env.wait_cycles(20_000);
    if (env.sb.n_cpl != n_cpl0)
      fail($sformatf(
           "%0d completions seen with CQ_SIZE 1, expected none (held)", env.sb.n_cpl - n_cpl0));
    check_tail("with CQ_SIZE 1 and five completions held", N_BEFORE);
    if (failed()) return;
    // The driver sets the ring up again; the held entries are then written.
    cq_setup();
    check_tail("after the completion ring's set-up", 0);
    done = 1'b0;
    for (int n = 0; n < 100_000 && !done; n += 16) begin
      env.wait_cycles(16);
      done = 1'b1;
      for (int e = 0; e < N_HELD; e++)
      if (env.mem.rd32(env.fw.cq_base + 16 * e) == 32'h0) done = 1'b0;
    end
    if (!done) begin
      fail("the five held completion entries were not all written within 100,000 cycles");
      return;
    end
    env.wait_cycles(200);
    for (int e = 0; e < N_HELD; e++) begin
      bnf_cpl c;
      c = new();
      for (int k = 0; k < 4; k++) c.w[k] = env.mem.rd32(env.fw.cq_base + 16 * e + 4 * k);
      if (c.phase() !== 1'b1)
        fail($sformatf(
             "entry %0d (%s) written with phase %0b: the tail %0d after the ring's reset has %s",
             e,
             c.sprint(),
             c.phase(),
             e,
             "phase 1"
             ));
    end
    if (failed()) return;
    wait_all(200_000);
    if (failed()) return;
    if (env.sb.n_cpl != n_cpl0 + N_HELD)
      fail($sformatf("%0d completions after the set-up, expected %0d", env.sb.n_cpl - n_cpl0, N_HELD
           ));
    check_tail("after the held entries", N_HELD);
    // The ring goes on and wraps.
    run_reads(N_AFTER);
    if (failed()) return;
    check_tail("after eleven more completions", N_HELD + N_AFTER);
  endtask

endclass
