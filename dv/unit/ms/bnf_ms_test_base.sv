// Min-sum decoder test environment (on bnf_tb_unit_test), with the LLR stream driver. A hard
// job's codeword is the model's encoding of random information with nerr random bit errors,
// streamed as {bit, mag} with random magnitude bits (the decoder ignores them for hard jobs;
// the model takes {bit, 2'b00}, bnf_m_hard_llr). A soft job's LLRs come from three reads of the
// codeword through the soft channel, combined by the model (bnf_m_combine). The model decodes
// (bnf_m_ms_decode) with the test's settings, which are also driven into cfg_ms_*. The result
// must carry the job's ctx and the model's ok and iter; on success the write-back slot's
// information words must hold the model's hard decisions, each written once, and so must they
// after a stop at the iteration limit (the model's final hard decisions); a job that is not
// decoded or is aborted writes nothing. Results may come in any order (matched by ctx). A job
// that the test does not abort must not report abort.
virtual class bnf_ms_test_base extends bnf_tb_unit_test;
  localparam int WS_INFO = 0;
  localparam int WS_CW = 1;
  localparam int WS_RX = 2;
  localparam int WS_DEC = 3;
  localparam int WS_R0 = 4;
  localparam int WS_R1 = 5;
  localparam int WS_R2 = 6;
  localparam int LW_IN = 0;

  virtual bnf_tb_llr_if llr_vif;
  bnf_tb_llr_driver llr;
  bnf_tb_soft_channel chan;
  bit random_mag;
  int unsigned n_soft;
  int unsigned n_limit;  // jobs that fail at the iteration limit
  int unsigned n_iter1;  // jobs that succeed in their first iteration

  function new(string name, virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new(name, ctl, ctab_vif, buf_vif, job_vif, res_vif, "ms", res_mask(), 1 << CTX_W);
    this.llr_vif = llr_vif;
    llr = new(llr_vif, jdrv);
    chan = new();
    random_mag = 1'b1;
    needs_rows = 1'b1;
  endfunction

  static function bit [63:0] res_mask();
    bit [63:0] m = '0;
    m[MS_RES_CTX_LSB+:CTX_W] = '1;
    m[MS_RES_OK_LSB] = 1'b1;
    m[MS_RES_ITER_LSB+:6] = '1;
    m[MS_RES_ABORT_LSB] = 1'b1;
    m[MS_RES_LIM_LSB] = 1'b1;
    return m;
  endfunction

  virtual task run_components();
    super.run_components();
    fork
      llr.run();
    join_none
  endtask

  // Random stalls on every port: job gaps, LLR valid gaps, result ready and write ready.
  virtual function void set_stalls(int unsigned pct, int unsigned max_len);
    super.set_stalls(pct, max_len);
    llr.gap.set(pct, max_len);
  endfunction

  virtual function void drive_cfg();
    bit [127:0] v = '0;
    v[MS_CFG_MAX_ITER_LSB+:6] = 6'(set.ms_max_iter);
    v[MS_CFG_OFFSET_LSB+:3]   = 3'(set.ms_offset);
    v[MS_CFG_HARD_MAG_LSB+:7] = 7'(set.ms_hard_mag);
    for (int i = 0; i < 4; i++) v[MS_CFG_SOFT_MAG_LSB+7*i+:7] = 7'(set.ms_soft_mag[i]);
    for (int t = 0; t < 8; t++) v[MS_CFG_SOFT_LLR_LSB+3*t+:3] = set.soft_llr[t];
    ctl.cfg = v;
  endfunction

  virtual function bit [63:0] job_payload(bnf_tb_job j);
    bit [63:0] p = '0;
    p[MS_JOB_SOFT_LSB] = j.is_soft;
    p[MS_JOB_SLOT_LSB+:SLOT_W] = SLOT_W'(j.slot);
    p[MS_JOB_CODE_LSB+:CODE_W] = CODE_W'(j.code);
    p[MS_JOB_CTX_LSB+:CTX_W] = CTX_W'(j.id);
    return p;
  endfunction

  virtual function int unsigned result_id(bit [63:0] p);
    return 32'(p[MS_RES_CTX_LSB+:CTX_W]);
  endfunction

  virtual function void check_result(bnf_tb_job j, bit [63:0] p);
    string d = j.describe();
    void'(expect_eq(64'(p[MS_RES_OK_LSB]), 64'(j.exp_ok), {d, ": ok"}));
    void'(expect_eq(64'(p[MS_RES_ITER_LSB+:6]), 64'(j.exp_iter), {d, ": iter"}));
    // no job of these tests is aborted
    void'(expect_eq(64'(p[MS_RES_ABORT_LSB]), 64'(0), {d, ": abort"}));
    // a decoded job that fails stops at the iteration limit; one that is not decoded (no
    // iteration: code rejected or never loaded) does not
    void'(expect_eq(64'(p[MS_RES_LIM_LSB]), 64'(!j.exp_ok && j.exp_iter != 0), {d, ": lim"}));
  endfunction

  virtual function void on_reset();
    llr.flush();
  endfunction

  virtual function void on_submit(bnf_tb_job j);
    llr.push_cw(LW_IN, codes.n_b[j.code], codes.z[j.code], random_mag && !j.is_soft);
  endfunction

  // The specification's hard min-sum error count of code c.
  function int unsigned ms_errors(int c);
    return bnf_tb_settings::ms_errors(codes.m_b[c], codes.m_b[0]);
  endfunction

  // Test-specific choice of job k: code, kind name, soft or hard, and for hard jobs the
  // bit-error count (soft jobs take the channel's errors).
  pure virtual function void pick(int unsigned k, output int c, output string kind,
                                  output bit is_soft, output int unsigned nerr);

  // Fills LW_IN with the job's LLRs and runs the model; returns the model's ok and iter.
  function bit prepare(int c, bit is_soft, int unsigned nerr, output int iter,
                       output int unsigned errors);
    bit ok;
    bnf_tb_ws::random_bits(WS_INFO, codes.info_bits(c));
    bnf_m_encode(c, WS_INFO, WS_CW);
    if (is_soft) begin
      chan.read3(WS_CW, codes.cw_bits(c), WS_R0, WS_R1, WS_R2);
      bnf_m_combine(c, WS_R0, WS_R1, WS_R2, LW_IN);
      errors = chan.n_hard_err;
    end else begin
      bnf_tb_ws::copy(WS_RX, WS_CW, codes.cw_bits(c));
      if (nerr != 0) bnf_m_rand_errors(WS_RX, codes.cw_bits(c), nerr, int'($urandom()));
      bnf_m_hard_llr(c, WS_RX, LW_IN);
      errors = nerr;
    end
    ok = 1'(bnf_m_ms_decode(c, int'(is_soft), LW_IN, WS_DEC, iter));
    // on success the final hard decisions satisfy H ("LDPC codec: formats and algorithms", early
    // termination)
    if (ok && !codes.h_zero(c, WS_DEC))
      fail("the model reports success on hard decisions with H*c != 0");
    return ok;
  endfunction

  // Makes the job once the model's decode of LW_IN is known (ok, iter).
  function bnf_tb_job finish_job(int unsigned k, int unsigned slot, int unsigned id, int c,
                                 string kind, bit is_soft, int unsigned errors, bit ok, int iter);
    bnf_tb_job j = new(k, c, slot, id);
    j.kind = $sformatf("%s %s, %0d errors", kind, is_soft ? "soft" : "hard", errors);
    j.is_soft = is_soft;
    j.nerr = errors;
    j.exp_ok = ok;
    j.exp_iter = iter;
    mem.fill_random(slot);
    j.snapshot(mem);
    // a success and a stop at the iteration limit both write the hard decisions back
    j.expect_words(WS_DEC, 0, codes.info_words(c));
    if (is_soft) n_soft++;
    if (!ok && iter == int'(set.ms_max_iter)) n_limit++;
    if (ok && iter == 1) n_iter1++;
    return j;
  endfunction

  virtual function bnf_tb_job make_job(int unsigned k, int unsigned slot, int unsigned id);
    int c;
    string kind;
    bit is_soft;
    int unsigned nerr;
    int unsigned errors;
    int iter;
    bit ok;
    pick(k, c, kind, is_soft, nerr);
    ok = prepare(c, is_soft, nerr, iter, errors);
    return finish_job(k, slot, id, c, kind, is_soft, errors, ok, iter);
  endfunction

  // True when jobs a and b were both accepted before either result.
  static function bit overlapped(bnf_tb_job a, bnf_tb_job b);
    return a.accept_cycle < b.done_cycle && b.accept_cycle < a.done_cycle;
  endfunction

  function void report();
    $display("%s", $sformatf({"INFO: %s: %0d jobs checked (%0d soft): %0d ok (%0d in the first ",
                              "iteration), %0d failed (%0d at the limit); %0d dropped by resets; ",
                              "up to %0d in flight"}, name, n_checked - n_dropped, n_soft, n_ok,
                               n_iter1, n_not_ok, n_limit, n_dropped, max_inflight));
  endfunction
endclass
