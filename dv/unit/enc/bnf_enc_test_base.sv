// Encoder test environment (on bnf_tb_unit_test). A job's information words are random or a
// pattern and every other word of its slot random; the reference model encodes the
// information; at done the slot must hold the model's codeword with every parity word written
// exactly once and nothing else written, and H*c = 0 (bnf_m_check) must hold on what the slot
// holds. The encoder must read the K_b * Z / W information words in one request from word 0
// (none for a code that is not loaded). The done handshake must return the job's slot and tag.
virtual class bnf_enc_test_base extends bnf_tb_unit_test;
  localparam int WS_INFO = 0;
  localparam int WS_CW = 1;
  localparam int WS_SLOT = 2;

  function new(string name, virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if done_vif);
    super.new(name, ctl, ctab_vif, buf_vif, job_vif, done_vif, "enc", done_mask(), NUM_TAGS);
  endfunction

  static function bit [63:0] done_mask();
    bit [63:0] m = '0;
    m[ENC_DONE_SLOT_LSB+:SLOT_W] = '1;
    m[ENC_DONE_TAG_LSB+:TAG_W]   = '1;
    return m;
  endfunction

  virtual function bit [63:0] job_payload(bnf_tb_job j);
    bit [63:0] p = '0;
    p[ENC_JOB_SLOT_LSB+:SLOT_W] = SLOT_W'(j.slot);
    p[ENC_JOB_CODE_LSB+:CODE_W] = CODE_W'(j.code);
    p[ENC_JOB_TAG_LSB+:TAG_W]   = TAG_W'(j.id);
    return p;
  endfunction

  virtual function int unsigned result_id(bit [63:0] p);
    return 32'(p[ENC_DONE_TAG_LSB+:TAG_W]);
  endfunction

  virtual function void check_result(bnf_tb_job j, bit [63:0] p);
    void'(expect_eq(
        64'(p[ENC_DONE_SLOT_LSB+:SLOT_W]), 64'(j.slot), $sformatf("%s: done slot", j.describe())
    ));
    if (!j.exp_ok) return;
    // H*c on the slot as the unit left it (the words are compared in check_slot)
    mem.store_ws(j.slot, WS_SLOT, codes.cw_words(j.code));
    n_checks++;
    if (bnf_m_check(j.code, WS_SLOT) != 1 || !codes.h_zero(j.code, WS_SLOT))
      fail($sformatf("%s: H*c != 0 on the encoded slot", j.describe()));
  endfunction

  // Information of a job: 0 random, 1 all zero, 2 all one, 3 one bit set, 4 alternating.
  function void make_info(int c, int pattern);
    int nbits = codes.info_bits(c);
    case (pattern)
      1: bnf_tb_ws::fill(WS_INFO, nbits, 32'h0000_0000);
      2: bnf_tb_ws::fill(WS_INFO, nbits, 32'hffff_ffff);
      3: begin
        bnf_tb_ws::fill(WS_INFO, nbits, 32'h0000_0000);
        bnf_tb_ws::set_bit(WS_INFO, $urandom_range(nbits - 1), 1'b1);
      end
      4: bnf_tb_ws::fill(WS_INFO, nbits, 32'h5555_5555);
      default: bnf_tb_ws::random_bits(WS_INFO, nbits);
    endcase
  endfunction

  // Test-specific choice of job k: its code and information pattern.
  pure virtual function void pick(int unsigned k, output int c, output int pattern);

  virtual function bnf_tb_job make_job(int unsigned k, int unsigned slot, int unsigned id);
    int c;
    int pattern;
    bnf_tb_job j;
    pick(k, c, pattern);
    j = new(k, c, slot, id);
    j.kind = (pattern == 0) ? "random" : $sformatf("pattern %0d", pattern);
    j.exp_ok = loaded[c];
    make_info(c, pattern);
    bnf_m_encode(c, WS_INFO, WS_CW);
    if (bnf_m_check(c, WS_CW) != 1 || !codes.h_zero(c, WS_CW))
      fail($sformatf("model codeword of job %0d fails H*c", k));
    mem.fill_random(slot);
    mem.load_ws(slot, WS_INFO, codes.info_words(c));
    j.snapshot(mem);
    // a job for a code that is not loaded reads and writes nothing ("LDPC encoder (bnf_ldpc_enc)")
    if (loaded[c]) begin
      j.expect_words(WS_CW, codes.info_words(c), codes.cw_words(c) - codes.info_words(c));
      j.exp_rreq_len = int'(codes.info_words(c)) - 1;
    end else j.kind = {j.kind, ", code not loaded"};
    return j;
  endfunction
endclass
