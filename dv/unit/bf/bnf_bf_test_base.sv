// Bit-flip decoder test environment (on bnf_tb_unit_test). A job's codeword is the model's
// encoding of random information with nerr distinct random bit errors (bnf_m_rand_errors); the
// received words fill the slot, the rest of the slot is random. The model decodes the received
// word (bnf_m_bf_decode) with the test's settings, which are also driven into cfg_bf_*. The
// result must carry the job's ctx and the model's ok, iter and flips; on success with flips > 0
// the information words of the slot must hold the model's decoded bits, each written once; on
// failure or with flips = 0 nothing may be written. The decoder must read the N_b * Z / W words
// of the slot from word 0 in consecutive requests of BF_RQ_WORDS words, the last shorter (none
// for a code that is not loaded). A job that the test does not abort must not report abort.
virtual class bnf_bf_test_base extends bnf_tb_unit_test;
  localparam int WS_INFO = 0;
  localparam int WS_CW = 1;
  localparam int WS_RX = 2;
  localparam int WS_DEC = 3;

  int unsigned n_wb;  // jobs with an expected write-back
  int unsigned n_limit;  // jobs that fail at the iteration limit
  // words per read request ("Bit-flip decoder (bnf_ldpc_bf)", "Ingest")
  localparam int BF_RQ_WORDS = 16;

  function new(string name, virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new(name, ctl, ctab_vif, buf_vif, job_vif, res_vif, "bf", res_mask(), 1 << CTX_W);
    rreq_chunk = BF_RQ_WORDS;
  endfunction

  static function bit [63:0] res_mask();
    bit [63:0] m = '0;
    m[BF_RES_CTX_LSB+:CTX_W] = '1;
    m[BF_RES_OK_LSB] = 1'b1;
    m[BF_RES_ITER_LSB+:6] = '1;
    m[BF_RES_FLIPS_LSB+:16] = '1;
    m[BF_RES_ABORT_LSB] = 1'b1;
    return m;
  endfunction

  virtual function void drive_cfg();
    bit [127:0] v = '0;
    v[BF_CFG_MAX_ITER_LSB+:6] = 6'(set.bf_max_iter);
    for (int i = 0; i < 3; i++) v[BF_CFG_THR_W_LSB+16*i+:16] = 16'(set.bf_thr_w[i]);
    for (int i = 0; i < 4; i++) v[BF_CFG_THR_T_LSB+3*i+:3] = 3'(set.bf_thr_t[i]);
    ctl.cfg = v;
  endfunction

  virtual function bit [63:0] job_payload(bnf_tb_job j);
    bit [63:0] p = '0;
    p[BF_JOB_SLOT_LSB+:SLOT_W] = SLOT_W'(j.slot);
    p[BF_JOB_CODE_LSB+:CODE_W] = CODE_W'(j.code);
    p[BF_JOB_CTX_LSB+:CTX_W]   = CTX_W'(j.id);
    return p;
  endfunction

  virtual function int unsigned result_id(bit [63:0] p);
    return 32'(p[BF_RES_CTX_LSB+:CTX_W]);
  endfunction

  virtual function void check_result(bnf_tb_job j, bit [63:0] p);
    string d = j.describe();
    void'(expect_eq(64'(p[BF_RES_OK_LSB]), 64'(j.exp_ok), {d, ": ok"}));
    void'(expect_eq(64'(p[BF_RES_ITER_LSB+:6]), 64'(j.exp_iter), {d, ": iter"}));
    void'(expect_eq(64'(p[BF_RES_FLIPS_LSB+:16]), 64'(j.exp_flips), {d, ": flips"}));
    // no job of these tests is aborted
    void'(expect_eq(64'(p[BF_RES_ABORT_LSB]), 64'(0), {d, ": abort"}));
  endfunction

  // Test-specific choice of job k: its code, a name for its kind and its bit-error count.
  pure virtual function void pick(int unsigned k, output int c, output string kind,
                                  output int unsigned nerr);

  // The specification's bit-flip error count of code c.
  function int unsigned bf_errors(int c);
    return bnf_tb_settings::bf_errors(codes.m_b[c], codes.m_b[0]);
  endfunction

  virtual function bnf_tb_job make_job(int unsigned k, int unsigned slot, int unsigned id);
    int c;
    string kind;
    int unsigned nerr;
    int iter;
    int flips;
    bnf_tb_job j;
    pick(k, c, kind, nerr);
    j = new(k, c, slot, id);
    j.kind = $sformatf("%s, %0d errors", kind, nerr);
    j.nerr = nerr;
    if (!loaded[c]) begin
      // reads nothing, ok = 0, iter = 0, flips = 0 ("Bit-flip decoder (bnf_ldpc_bf)")
      j.kind = {j.kind, ", code not loaded"};
      j.exp_ok = 1'b0;
      j.exp_iter = 0;
      j.exp_flips = 0;
      mem.fill_random(slot);
      j.snapshot(mem);
      return j;
    end
    bnf_tb_ws::random_bits(WS_INFO, codes.info_bits(c));
    bnf_m_encode(c, WS_INFO, WS_CW);
    bnf_tb_ws::copy(WS_RX, WS_CW, codes.cw_bits(c));
    if (nerr != 0) bnf_m_rand_errors(WS_RX, codes.cw_bits(c), nerr, int'($urandom()));
    j.exp_ok = 1'(bnf_m_bf_decode(c, WS_RX, WS_DEC, iter, flips));
    // the specification's success condition, S = 0, on the model's decoded bits
    if (j.exp_ok && !codes.h_zero(c, WS_DEC))
      fail($sformatf("job %0d: the model reports success on bits with H*c != 0", k));
    j.exp_iter  = iter;
    j.exp_flips = flips;
    mem.fill_random(slot);
    mem.load_ws(slot, WS_RX, codes.cw_words(c));
    j.snapshot(mem);
    j.exp_rreq_len = int'(codes.cw_words(c)) - 1;
    if (j.exp_ok && flips != 0) begin
      j.expect_words(WS_DEC, 0, codes.info_words(c));
      n_wb++;
    end
    if (!j.exp_ok && iter == int'(set.bf_max_iter)) n_limit++;
    return j;
  endfunction

  function void report();
    $display("%s", $sformatf({"INFO: %s: %0d jobs checked: %0d ok (%0d written back), %0d ",
                              "failed (%0d at the limit); %0d dropped by resets; up to %0d in ",
                              "flight"}, name, n_checked - n_dropped, n_ok, n_wb, n_not_ok,
                               n_limit, n_dropped, max_inflight));
  endfunction
endclass
