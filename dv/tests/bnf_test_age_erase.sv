// age_erase: an aged erase is not passed by the programs that arrive after it.
//
// Requirements: the die scheduler "arbitrates reads first, with aging so that background work
// cannot starve"; Die scheduler, rule 5 (a write or erase head older than AGE_LIMIT is served
// before reads). On one die, with pairing, chaining and suspend off and AGE_LIMIT 1 (64 core
// cycles, so that every queued program and the erase are aged), programs of distinct blocks
// (host-write ring) are kept four deep in the die's queue (four submitted and not started);
// after the sixth, an erase of another block (erase/maintenance ring, no same-block
// predecessor) is submitted and taken in, and the stream goes on for N_AFTER more programs.
// Once the erase has aged, at most one command of its die taken in after it may start on the
// die before it (the one whose decision may already be in flight). Counted from the die
// model's start records: the programs submitted after the erase was taken in that started
// before it; more than one fails the test. Every completion is checked by the scoreboard.
// Printed as "MEASURE age_erase_passed_by <n> of <N_AFTER> (bound 1)".
class bnf_test_age_erase extends bnf_test_sched_base;

  localparam int N_BEFORE = 6;
  localparam int N_AFTER = 8;
  localparam int DEPTH = 4;

  function new(bnf_env env);
    super.new("age_erase", env);
  endfunction

  virtual task body();
    bnf_desc early[$];
    bnf_desc late[$];
    bnf_desc all[$];
    bnf_desc er;
    realtime tf;
    int die;
    int n;
    int blk;
    // A program's time well above the staging of the next one (two codewords), so the write
    // head is always eligible and the die never idles for want of a staged program.
    env.set_array_times(500, (NUM_DIES >= 32) ? 2000 : 3000, 2000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 2;
    env.fw.mp_en = 1'b0;
    env.fw.cache_en = 1'b0;
    env.fw.susp_en = 1'b0;
    env.mem.ready_pct = 100;
    init_env();
    if (failed()) return;
    start_mon();
    env.fw.wr(R_AGE_LIMIT, 1);
    die = 0;
    blk = 20;
    while (early.size() + late.size() < N_BEFORE + N_AFTER) begin
      if (failed()) return;
      if (n_not_started(all) < DEPTH) begin
        bnf_desc p;
        p = env.new_program(RING_HOST_WR, die, env.make_row(blk, 0));
        blk += 2;
        env.submit(p);
        all.push_back(p);
        if (early.size() < N_BEFORE) begin
          early.push_back(p);
          if (early.size() == N_BEFORE) begin
            er = env.new_erase(RING_MAINT, die, env.make_row(61, 0));
            submit_taken(er, tf);
            if (failed()) return;
          end
        end else begin
          late.push_back(p);
        end
      end else begin
        env.wait_cycles(32);
      end
    end
    wait_all(2_000_000);
    if (failed()) return;
    if (start_idx(er) < 0) begin
      fail("the erase never started on its die");
      return;
    end
    n = n_started_before(late, er);
    $display("MEASURE age_erase_passed_by %0d of %0d (bound 1)", n, N_AFTER);
    if (n > 1)
      fail($sformatf(
           "%0d of the %0d programs taken in after the erase started on die %0d before it %s;%s",
           n,
           N_AFTER,
           die,
           "(at most 1 once the erase has aged)",
           start_story(
               die, tf
           )
           ));
  endtask

endclass
