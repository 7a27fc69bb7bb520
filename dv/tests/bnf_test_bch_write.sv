// bch_write: the outer BCH code's write path and code-table field (the Outer BCH code page,
// sections "Code-table field" and "Write path").
//
// The last code slot (cb = NUM_CODES - 1) first takes a header word 2 with bch_t = T_MAX + 1:
// the write must be refused with PSLVERR and ERR_STATUS[9], and so must the following write
// of header word 0 of the code, while CTAB_STATUS still shows the code loaded (nothing reached
// the copies), and BCH_STATUS must show T_MAX and the marked code. Then the configuration's
// BCH-enabled code (codes_<cfg>_bch.hex, bch_t = T_MAX) is loaded into cb (which clears the
// mark), and a page of that code and a page of code 0 (no BCH parity) are programmed at once
// on two dies, so that the DMA stages sectors of both kinds back to back; then both pages are
// read back with +ERRORS bit errors per codeword (default 8). The scoreboard checks each page
// the dies hold against the reference model's image (CRC-32, BCH parity and padding from the
// outer BCH model, LDPC parity, randomized) and every sector in host memory against what was
// programmed; the decodes of the 131-column code are checked against the model as every decode
// is.
class bnf_test_bch_write extends bnf_test_base;

  function new(bnf_env env);
    super.new("bch_write", env);
  endfunction

  // A CTAB_DATA write at word address a of code cb that must be refused.
  task expect_refused(int cb, int a, logic [31:0] data, string what);
    bit err;
    logic [31:0] v;
    env.fw.wr(R_CTAB_SEL, {3'd0, 13'(a), 14'd0, 2'(cb)});
    env.fw.apb.write(R_CTAB_DATA, data, 4'hF, err);
    if (!err) fail($sformatf("%s: CTAB_DATA write %08h accepted, expected PSLVERR", what, data));
    env.fw.rd(R_ERR_STATUS, v);
    if (v[9] !== 1'b1) fail($sformatf("%s: ERR_STATUS %08h without the code-table bit", what, v));
    env.fw.wr(R_ERR_STATUS, 32'h1 << 9);
  endtask

  virtual task body();
    logic [31:0] img[CTAB_WORDS];
    logic [31:0] v;
    bnf_desc p[2];
    bnf_desc r[2];
    int cb;
    int die[2];
    int row[2];
    int nerr;
    string path;
    env.set_array_times(plusarg_int("T_R", 600), plusarg_int("T_PROG", 2500), 3000);
    nerr = plusarg_int("ERRORS", 8);
    if (nerr > 0) begin
      env.err.mode = ERR_FIXED;
      env.err.fixed_n[0] = nerr;
    end else begin
      env.err.mode = ERR_ZERO;
    end
    init_env();
    if (failed()) return;
    cb   = NUM_CODES - 1;
    path = $sformatf("%s/codes_%s_bch.hex", env.fw.cases_dir, env.fw.cfg_name);
    env.fw.read_code_image(path, img);
    if (img[2][19:16] != 4'(BCH_T_MAX))
      fail($sformatf("%s: bch_t %0d, expected T_MAX %0d", path, img[2][19:16], BCH_T_MAX));
    // A strength above T_MAX: word 2 refused, then header word 0 of the marked code.
    expect_refused(cb, 2, {img[2][31:20], 4'(BCH_T_MAX + 1), img[2][15:0]}, "bch_t = T_MAX + 1");
    expect_refused(cb, 0, img[0], "header word 0 after a refused bch_t");
    env.fw.rd(R_CTAB_STATUS, v);
    if (v[8+cb] !== 1'b1)
      fail($sformatf("code %0d not loaded after refused writes (CTAB_STATUS %08h)", cb, v));
    // BCH_STATUS: T_MAX and the marked code.
    env.fw.rd(R_BCH_STATUS, v);
    if (v[3:0] != 4'(BCH_T_MAX) || v[11:8] != 4'(1 << cb))
      fail($sformatf("BCH_STATUS %08h, expected T_MAX %0d and code %0d marked", v, BCH_T_MAX, cb));
    if (failed()) return;
    // The BCH-enabled code in cb, in the block and in the model.
    env.fw.load_code(cb, path);
    env.model.load_code(cb, path);
    env.fw.rd(R_BCH_STATUS, v);
    if (v[11:8] != 4'd0) fail($sformatf("BCH_STATUS %08h: a code marked after a valid word 2", v));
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
    for (int i = 0; i < 2; i++) begin
      r[i] = env.new_read(RING_HOST_RD, die[i], row[i], 0, env.fw.cw_per_page, (i == 0) ? cb : 0);
      env.submit(r[i]);
    end
    wait_all(2_000_000);
    if (failed()) return;
    if (env.sb.n_pages_checked != 2)
      fail($sformatf("%0d pages checked on the dies, expected 2", env.sb.n_pages_checked));
    if (env.sb.n_sectors_checked != 2 * env.fw.cw_per_page)
      fail($sformatf(
           "%0d sectors checked in host memory, expected %0d",
           env.sb.n_sectors_checked,
           2 * env.fw.cw_per_page
           ));
  endtask

endclass
