// bnf_test_bch_base: what the outer BCH read-path tests share (the Outer BCH code page,
// sections "Read path", "Recovery with BCH" and "Registers").
//
// The configuration's BCH-enabled code (codes_<cfg>_bch.hex, bch_t = T_MAX) is loaded into the
// last code slot, in the block and in the reference model. BCH_CTRL is written through the APB
// driver and the model's copy (bnf_tlm_bch.en) follows every accepted write; the counters
// BCH_SYN_NZ, BCH_CORR, BCH_FAIL and BCH_BITS are compared with the model's. Register answers
// that break the Registers section (PSLVERR on a specified register, a wrong reset value, a
// counter that differs from the model) are collected in reg_bad and fail the test at its end
// (finish_regs), so that a run also shows what the reads came back with; a read whose
// completion differs from the model's prediction fails the test at once (scoreboard).
virtual class bnf_test_bch_base extends bnf_test_base;

  // The Outer BCH code page, "Registers"
  localparam logic [15:0] R_BCH_CTRL = 16'h0680;
  localparam logic [15:0] R_BCH_SYN_NZ = 16'h0688;
  localparam logic [15:0] R_BCH_CORR = 16'h068C;
  localparam logic [15:0] R_BCH_FAIL = 16'h0690;
  localparam logic [15:0] R_BCH_BITS = 16'h0694;

  int cb;  // code slot of the BCH-enabled code
  string reg_bad[$];

  function new(string name, bnf_env env);
    super.new(name, env);
  endfunction

  function void reg_fail(string why);
    reg_bad.push_back(why);
    bnf_report::info(0, name, {"register check: ", why});
  endfunction

  // Loads the BCH-enabled code into the last code slot (block and model).
  task load_bch_code();
    logic [31:0] img[CTAB_WORDS];
    string path;
    cb   = NUM_CODES - 1;
    path = $sformatf("%s/codes_%s_bch.hex", env.fw.cases_dir, env.fw.cfg_name);
    env.fw.read_code_image(path, img);
    if (img[2][19:16] != 4'(BCH_T_MAX))
      fail($sformatf("%s: bch_t %0d, expected T_MAX %0d", path, img[2][19:16], BCH_T_MAX));
    env.fw.load_code(cb, path);
    env.model.load_code(cb, path);
  endtask

  task reg_rd(logic [15:0] a, string what, output logic [31:0] v, output bit ok);
    bit err;
    env.fw.apb.read(a, v, err);
    ok = !err;
    if (err) reg_fail($sformatf("read of %s (%04h) answered PSLVERR", what, a));
  endtask

  // BCH_CTRL after the block's reset: bch_en = 1 (the Registers section's reset value).
  task check_ctrl_reset();
    logic [31:0] v;
    bit ok;
    reg_rd(R_BCH_CTRL, "BCH_CTRL", v, ok);
    if (ok && v !== 32'h1) reg_fail($sformatf("BCH_CTRL %08h after reset, expected 00000001", v));
  endtask

  // Writes BCH_CTRL.en, reads it back; the model follows an accepted write.
  task set_bch(bit on);
    logic [31:0] v;
    bit err;
    bit ok;
    env.fw.apb.write(R_BCH_CTRL, {31'h0, on}, 4'hF, err);
    if (err) begin
      reg_fail($sformatf("write %0d to BCH_CTRL answered PSLVERR", on));
      // the prediction follows the test's intent; the block has no register to hold it
      env.model.bch.en = on;
      return;
    end
    env.model.bch.en = on;
    reg_rd(R_BCH_CTRL, "BCH_CTRL", v, ok);
    if (ok && v !== {31'h0, on}) reg_fail($sformatf("BCH_CTRL %08h after writing %0d", v, on));
  endtask

  // The four counters against the model's (all of them, or only the engine's three when
  // syn_nz_too is clear).
  task check_bch_counters(string what, bit syn_nz_too = 1'b1);
    logic [31:0] v[4];
    bit ok[4];
    int unsigned e[4];
    string nm[4];
    nm   = '{"BCH_SYN_NZ", "BCH_CORR", "BCH_FAIL", "BCH_BITS"};
    e[0] = env.model.bch.n_syn_nz;
    e[1] = env.model.bch.n_corr;
    e[2] = env.model.bch.n_fail;
    e[3] = env.model.bch.n_bits;
    reg_rd(R_BCH_SYN_NZ, nm[0], v[0], ok[0]);
    reg_rd(R_BCH_CORR, nm[1], v[1], ok[1]);
    reg_rd(R_BCH_FAIL, nm[2], v[2], ok[2]);
    reg_rd(R_BCH_BITS, nm[3], v[3], ok[3]);
    for (int k = (syn_nz_too ? 0 : 1); k < 4; k++)
      if (ok[k] && v[k] !== 32'(e[k]))
        reg_fail($sformatf("%s: %s %0d, the model expects %0d", what, nm[k], v[k], e[k]));
    $display("MEASURE %s counters %s: BCH_SYN_NZ %s BCH_CORR %s BCH_FAIL %s BCH_BITS %s", name,
             what, cnt_str(v[0], ok[0]), cnt_str(v[1], ok[1]), cnt_str(v[2], ok[2]), cnt_str(
             v[3], ok[3]));
    $display("MEASURE %s model counters %s: BCH_SYN_NZ %0d BCH_CORR %0d BCH_FAIL %0d BCH_BITS %0d",
             name, what, e[0], e[1], e[2], e[3]);
  endtask

  // A counter's value as read, or PSLVERR.
  function string cnt_str(logic [31:0] v, bit ok);
    return ok ? $sformatf("%0d", v) : "PSLVERR";
  endfunction

  // PERF_CTRL's clear: the four counters zero, in the block and in the model.
  task clear_counters();
    env.fw.wr(R_PERF_CTRL, 32'h1);
    env.model.bch.clear_counters();
    check_bch_counters("after the PERF_CTRL clear");
  endtask

  // The collected register failures fail the test.
  function void finish_regs();
    if (reg_bad.size() != 0)
      fail($sformatf("%0d register checks failed, first: %s", reg_bad.size(), reg_bad[0]));
  endfunction

  function bnf_tlm_pred pred_of(bnf_desc d);
    foreach (env.sb.done_q[j]) if (env.sb.done_q[j].d == d) return env.sb.done_q[j];
    return null;
  endfunction

  // Whether sector i of read r in host memory equals the data and metadata that program w
  // staged for codeword cw (an independent check of "returned correct", beside the
  // scoreboard's comparison with the prediction).
  function bit sector_is_programmed(bnf_desc r, int i, bnf_desc w, int cw);
    byte unsigned got[];
    env.mem.read_bytes(r.daddr + SECTOR_DATA_BYTES * i, SECTOR_DATA_BYTES, got);
    foreach (got[b]) if (got[b] != w.data[SECTOR_DATA_BYTES*cw+b]) return 1'b0;
    env.mem.read_bytes(r.maddr + META_REC_BYTES * i, SECTOR_META_BYTES, got);
    foreach (got[b]) if (got[b] != w.meta[SECTOR_META_BYTES*cw+b]) return 1'b0;
    return 1'b1;
  endfunction

endclass
