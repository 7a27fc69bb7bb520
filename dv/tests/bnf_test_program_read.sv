// program_read: one program and then one read of the same page, end to end.
//
// A whole page of random sectors is programmed on a die chosen by the seed, then read back in
// full. The scoreboard checks the page the die holds against the reference model's image
// (CRC-32 inserted, encoded, randomized) and every sector and metadata record written to host
// memory. +ERRORS=<n> adds n bit errors per codeword to the read (fixed-count mode).
class bnf_test_program_read extends bnf_test_base;

  function new(bnf_env env);
    super.new("program_read", env);
  endfunction

  virtual task body();
    bnf_desc p;
    bnf_desc r;
    int die;
    int row;
    int nerr;
    env.set_array_times(plusarg_int("T_R", 600), plusarg_int("T_PROG", 2500), 3000);
    nerr = plusarg_int("ERRORS", 0);
    if (nerr > 0) begin
      env.err.mode = ERR_FIXED;
      env.err.fixed_n[0] = nerr;
    end else begin
      env.err.mode = ERR_ZERO;
    end
    init_env();
    if (failed()) return;
    die = env.rng.range(0, NUM_DIES - 1);
    row = env.make_row(env.rng.range(0, 4095), env.rng.range(0, 255));
    p   = env.new_program(RING_HOST_WR, die, row);
    run_one(p);
    if (failed()) return;
    r = env.new_read(RING_HOST_RD, die, row, 0, env.fw.cw_per_page);
    run_one(r);
    if (failed()) return;
    if (env.sb.n_pages_checked != 1)
      fail($sformatf("%0d pages checked on the die, expected 1", env.sb.n_pages_checked));
    if (env.sb.n_sectors_checked != env.fw.cw_per_page)
      fail($sformatf(
           "%0d sectors checked in host memory, expected %0d",
           env.sb.n_sectors_checked,
           env.fw.cw_per_page
           ));
  endtask

endclass
