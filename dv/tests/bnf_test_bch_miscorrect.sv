// bch_miscorrect: with the outer BCH code, a CRC-32 mismatch is never returned as good (the
// Outer BCH code page, "Recovery with BCH": a CRC mismatch after an engine success reports
// UNCORR, and a zero syndrome with a CRC mismatch stays uncorrectable).
//
// One page of the configuration's BCH-enabled code (last code slot) is programmed and read
// with no read errors; the die model adds a crafted LDPC codeword of that code to the cells of
// four of its codewords (so each decoder sees an LDPC codeword, zero LDPC syndrome, whose
// information part differs from the programmed one), built by the model from random covered
// bits:
//   cw 0  a BCH codeword plus t flipped covered bits: the BCH syndromes are those of the t
//         flips, the engine corrects them and lands on another BCH codeword (a miscorrection
//         by construction), whose CRC-32 does not match: UNCORR with the CRC and BCH flags;
//   cw 1  a BCH codeword: zero BCH syndromes, CRC-32 mismatch: UNCORR with the CRC flag;
//   cw 2  a BCH codeword plus t + 2 flipped covered bits: more than t residual errors, for
//         which the engine fails or miscorrects (the model says which); uncorrectable;
//   cw 3  random covered bits without BCH parity: thousands of residual errors; uncorrectable;
//   cw 4 .. 7 untouched: good.
// BCH_CTRL.en is at its reset value (1). The ladder has one retry step, so an engine failure
// goes through hard min-sum, the retry step and the soft read before UNCORR. The model's
// probes of the codewords, before the read, must predict each case as listed (cw 0: UNCORR
// with the CRC and BCH flags; cw 1: UNCORR with the CRC flag at tier 0, no BCH flag; cw 2, 3:
// UNCORR; the others good), else the case was not set up and the test fails; the
// scoreboard compares every completion, decoder run, report and sector with the prediction;
// the test also requires that no crafted codeword completes good, that the untouched ones
// return their programmed data, that the read's error-log record carries the CRC bit [85] and
// the BCH bit [87], and that the four BCH counters equal the model's.
class bnf_test_bch_miscorrect extends bnf_test_bch_base;

  function new(bnf_env env);
    super.new("bch_miscorrect", env);
  endfunction

  // t_extra distinct covered positions (0 .. K - 1).
  function void rand_positions(int n, ref int pos[$]);
    bit used[int];
    pos.delete();
    while (pos.size() < n) begin
      int q;
      q = env.rng.range(0, INFO_BITS - 1);
      if (!used.exists(q)) begin
        used[q] = 1'b1;
        pos.push_back(q);
      end
    end
  endfunction

  virtual task body();
    bnf_desc w;
    bnf_desc r;
    bnf_tlm_pred q;
    bnf_cpl c;
    logic [127:0] recs[$];
    int die;
    int row;
    int cwb;
    int t;
    int found;
    logic [7:0] fm;
    logic [31:0] info;
    string what[4];
    env.fw.retry_steps = 1;
    env.fw.retry_set[0] = {8'h3C, 8'hA5, 8'h10, 8'hFD};
    env.fw.retry_set[1] = {8'h3D, 8'hA5, 8'h11, 8'h03};
    env.fw.soft_set = '{15, 0, 1};
    env.err.mode = ERR_ZERO;
    env.sb.chk_cw = 1'b1;
    env.sb.trk.enable(1'b1);
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    t = BCH_T_MAX;
    init_env();
    if (failed()) return;
    check_ctrl_reset();
    load_bch_code();
    if (failed()) return;
    die = env.rng.range(0, NUM_DIES - 1);
    row = env.make_row(env.rng.range(0, 4095), env.rng.range(0, 255));
    w   = env.new_program(RING_HOST_WR, die, row, cb);
    run_one(w, 4_000_000);
    if (failed()) return;
    cwb  = env.model.cw_bytes[cb];
    what = '{"miscorrection", "zero syndrome", "t + 2 errors", "no BCH parity"};
    for (int k = 0; k < 4; k++) begin
      byte unsigned pat[];
      int pos[$];
      rand_positions((k == 0) ? t : (k == 2) ? t + 2 : 0, pos);
      env.model.bch.make_pattern(cb, env.rng.next32(), k != 3, pos, pat);
      env.err.add_xor(die, row, cwb * k, pat);
    end
    // The cases as set up, in the model's probes of each codeword (before the read)
    for (int k = 0; k < env.fw.cw_per_page; k++) begin
      bnf_tlm_pred pk;
      bit ok;
      pk = env.model.probe_cw(die, row, k, cb);
      case (k)
        0: ok = pk.cw_status[0] == ST_UNCORR && pk.cw_crc[0] && pk.bch_of(0);
        1:
        ok = pk.cw_status[0] == ST_UNCORR && pk.cw_crc[0] && !pk.bch_of(0) &&
            pk.cw_tier[0] == TIER_BF;
        2, 3: ok = pk.cw_status[0] == ST_UNCORR;
        default: ok = pk.cw_status[0] == ST_OK;
      endcase
      if (!ok)
        fail($sformatf(
             "cw %0d (%s): the model predicts %s", k, (k < 4) ? what[k] : "untouched", pk.sprint()
             ));
    end
    if (failed()) return;
    r = env.new_read(RING_HOST_RD, die, row, 0, env.fw.cw_per_page, cb);
    env.submit(r);
    wait_all(plusarg_int("MAX_CYCLES", 8_000_000));
    if (failed()) return;
    q = pred_of(r);
    if (q == null || !env.cpl_of.exists(int'(r.cid))) begin
      fail($sformatf("%s has no prediction or completion", r.sprint()));
      return;
    end
    c = env.cpl_of[int'(r.cid)];
    fm = c.fail_mask();
    info = c.info();
    // What came back
    for (int k = 0; k < 4; k++)
      if (!fm[k])
        fail($sformatf(
             "%s (cw %0d): returned as good (completion %s; model %s)",
             what[k],
             k,
             c.sprint(),
             q.sprint()
             ));
    for (int k = 4; k < env.fw.cw_per_page; k++)
      if (fm[k] || !sector_is_programmed(r, k, w, k))
        fail($sformatf(
             "cw %0d: not returned with its programmed data (completion %s)", k, c.sprint()));
    if (c.status() != ST_UNCORR || !info[15] || !info[13])
      fail($sformatf(
           "completion %s: expected UNCORR with word 1 [15] (CRC) and [13] (BCH) set", c.sprint()));
    // The error-log record of the read
    env.fw.read_log(recs);
    found = -1;
    foreach (recs[j]) if (recs[j][15:0] == r.cid) found = j;
    if (found < 0) begin
      fail($sformatf("no error-log record for %s", r.sprint()));
    end else begin
      if (recs[found][23:16] != ST_UNCORR || !recs[found][85] || !recs[found][87])
        fail($sformatf(
             "error-log record %032h: expected UNCORR with the CRC bit 85 and the BCH bit 87",
             recs[found]
             ));
    end
    check_bch_counters("after the read");
    foreach (what[k])
      $display("MEASURE bch_miscorrect %s cw %0d %s: model %s", CFG_NAME, k, what[k], q.sprint());
    $display("MEASURE bch_miscorrect %s completion %s", CFG_NAME, c.sprint());
    finish_regs();
  endtask

endclass
