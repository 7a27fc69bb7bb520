// bch_read_smoke: reads of a BCH-enabled page through the outer BCH read path (the Outer BCH
// code page, sections "Read path", "Recovery with BCH" and "Registers").
//
// The configuration's BCH-enabled code (codes_<cfg>_bch.hex) is loaded into the last code slot
// and one page of it and one page of code 0 are programmed. BCH_CTRL must read its reset value
// (enabled) and the four counters zero. Then, with BCH_CTRL.en set:
// - both pages are read with +ERRORS bit errors per codeword (default 8) at the default read
//   offset, which the bit-flip decoder corrects: every checked result has zero syndromes, so
//   the counters stay zero;
// - the BCH page is read with +HEAVY errors per codeword (default 600) at the default offset and
//   none at the other offsets: both hard decoders fail, the min-sum decoder stops at its limit
//   and writes its hard decisions back, their syndromes are nonzero, the correction engine
//   fails on each, and the codeword goes to the first retry step as the model predicts (the
//   re-read at another offset is clean). So BCH_SYN_NZ and BCH_FAIL count one per codeword
//   of the page, BCH_CORR and BCH_BITS stay zero, and BCH_STATUS shows an empty queue;
// - with BCH_CTRL.en clear, the same heavy read changes no counter;
// - PERF_CTRL's clear zeroes the counters.
// The scoreboard checks every completion (completion word 1, bit 13 included, stays as the
// model predicts: no codeword corrected by BCH), every decoder run and every sector against
// the reference model, which predicts the reads as LDPC decodes.
class bnf_test_bch_read_smoke extends bnf_test_base;

  // The Outer BCH code page, section Registers
  localparam logic [15:0] R_BCH_CTRL = 16'h0680;
  localparam logic [15:0] R_BCH_SYN_NZ = 16'h0688;
  localparam logic [15:0] R_BCH_CORR = 16'h068C;
  localparam logic [15:0] R_BCH_FAIL = 16'h0690;
  localparam logic [15:0] R_BCH_BITS = 16'h0694;

  function new(bnf_env env);
    super.new("bch_read_smoke", env);
  endfunction

  // Reads the four counters and compares them with the expected values.
  task expect_counts(string what, int nz, int corr, int fl, int bits);
    logic [31:0] v[4];
    env.fw.rd(R_BCH_SYN_NZ, v[0]);
    env.fw.rd(R_BCH_CORR, v[1]);
    env.fw.rd(R_BCH_FAIL, v[2]);
    env.fw.rd(R_BCH_BITS, v[3]);
    if (v[0] != 32'(nz) || v[1] != 32'(corr) || v[2] != 32'(fl) || v[3] != 32'(bits))
      fail($sformatf(
           "%s: BCH_SYN_NZ %0d, BCH_CORR %0d, BCH_FAIL %0d, BCH_BITS %0d; expected %0d %0d %0d %0d",
           what,
           v[0],
           v[1],
           v[2],
           v[3],
           nz,
           corr,
           fl,
           bits
           ));
    else
      bnf_report::info(1, name, $sformatf(
                       "%s: BCH_SYN_NZ %0d, BCH_CORR %0d, BCH_FAIL %0d, BCH_BITS %0d",
                       what,
                       v[0],
                       v[1],
                       v[2],
                       v[3]
                       ));
  endtask

  // Reads page (die, row) of code c and waits for its completion.
  task read_page(int die, int row, int c);
    bnf_desc r;
    r = env.new_read(RING_HOST_RD, die, row, 0, env.fw.cw_per_page, c);
    env.submit(r);
    wait_all(4_000_000);
  endtask

  virtual task body();
    logic [31:0] v;
    bnf_desc p[2];
    int cb;
    int die[2];
    int row[2];
    int nerr;
    int heavy;
    int ncw;
    string path;
    env.set_array_times(plusarg_int("T_R", 600), plusarg_int("T_PROG", 2500), 3000);
    nerr = plusarg_int("ERRORS", 8);
    heavy = plusarg_int("HEAVY", 600);
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = 0;
    init_env();
    if (failed()) return;
    cb   = NUM_CODES - 1;
    path = $sformatf("%s/codes_%s_bch.hex", env.fw.cases_dir, env.fw.cfg_name);
    env.fw.load_code(cb, path);
    env.model.load_code(cb, path);
    env.fw.rd(R_BCH_CTRL, v);
    if (v != 32'h1) fail($sformatf("BCH_CTRL %08h after reset, expected 00000001", v));
    expect_counts("after reset", 0, 0, 0, 0);
    if (failed()) return;
    die[0] = env.rng.range(0, NUM_DIES - 1);
    die[1] = (die[0] + 1 + env.rng.range(0, NUM_DIES - 2)) % NUM_DIES;
    for (int i = 0; i < 2; i++) begin
      row[i] = env.make_row(env.rng.range(0, 4095), env.rng.range(0, 255));
      p[i]   = env.new_program(RING_HOST_WR, die[i], row[i], (i == 0) ? cb : 0);
      env.submit(p[i]);
    end
    wait_all(2_000_000);
    if (failed()) return;
    ncw = env.fw.cw_per_page;
    // Sparse errors: bit-flip decodes, zero syndromes.
    env.err.fixed_n[0] = nerr;
    read_page(die[0], row[0], cb);
    read_page(die[1], row[1], 0);
    if (failed()) return;
    expect_counts("sparse errors", 0, 0, 0, 0);
    // Heavy errors: min-sum stops at its limit, the engine fails, the first retry step decodes.
    env.err.fixed_n[0] = heavy;
    read_page(die[0], row[0], cb);
    if (failed()) return;
    expect_counts("heavy errors, BCH on", ncw, 0, ncw, 0);
    env.fw.rd(R_BCH_STATUS, v);
    if (v[18:16] != 3'd0) fail($sformatf("BCH_STATUS %08h: jobs left in the engine's queue", v));
    // BCH off: nothing is checked.
    env.fw.wr(R_BCH_CTRL, 32'h0);
    env.fw.rd(R_BCH_CTRL, v);
    if (v != 32'h0) fail($sformatf("BCH_CTRL %08h after writing 0", v));
    read_page(die[0], row[0], cb);
    if (failed()) return;
    expect_counts("heavy errors, BCH off", ncw, 0, ncw, 0);
    env.fw.wr(R_BCH_CTRL, 32'h1);
    env.fw.wr(R_PERF_CTRL, 32'h1);
    expect_counts("after PERF_CTRL clear", 0, 0, 0, 0);
    if (env.sb.n_sectors_checked != 4 * ncw)
      fail($sformatf(
           "%0d sectors checked in host memory, expected %0d", env.sb.n_sectors_checked, 4 * ncw));
  endtask

endclass
