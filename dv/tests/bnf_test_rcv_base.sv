// bnf_test_rcv_base: what the recovery-ladder tests share.
//
// A full-length retry ladder (RETRY_STEPS = 8) whose offset sets lie far apart: signed offset
// steps -3, +3, -9, +9, -15, +15, -21, +21 in the first feature byte (sets 0 and 1, the soft
// read's lower and higher references, 0.3 state distances from the centre), with distinct
// values in the other three feature bytes so that the whole set-features payload is checked.
// The die model runs in reliability mode; a test places a page's read-offset optimum and cell
// noise where the reference model predicts the outcome it wants (search_page), so every
// codeword lands on its tier by construction and the prediction is then checked against the
// design, codeword by codeword (the scoreboard's per-codeword checks, enabled here). Error-log
// records of failed commands are compared with the prediction (check_log).
virtual class bnf_test_rcv_base extends bnf_test_base;

  localparam int OFFS[8] = '{-3, 3, -9, 9, -15, 15, -21, 21};

  typedef struct {
    real sigma;
    int  opt;
  } page_err_t;

  bnf_desc rd_cmds[$];

  function new(string name, bnf_env env);
    super.new(name, env);
  endfunction

  // Settings before init_env: the full ladder, the codec iteration limits (+BF_MAX_ITER,
  // +MS_MAX_ITER; the reset values 12 and 20 unless given) and two codewords per page.
  function void setup_ladder();
    for (int k = 0; k < 8; k++) begin
      logic [7:0] o;
      o = 8'(OFFS[k]);
      env.fw.retry_set[k] = {8'h3C ^ 8'(k), 8'hA5, 8'h10 + 8'(k), o};
    end
    env.fw.retry_steps = 8;
    env.fw.soft_set = '{15, 0, 1};
    env.fw.bf_max_iter = plusarg_int("BF_MAX_ITER", 12);
    env.fw.ms_max_iter = plusarg_int("MS_MAX_ITER", 20);
    env.fw.cw_per_page = 2;
    env.err.mode = ERR_RELIAB;
    env.err.sigma = 0.30;
    env.err.step = 0.10;
    env.err.opt_default = 0;
    env.sb.chk_cw = 1'b1;
    env.sb.trk.enable(1'b1);
  endfunction

  // Programs a page of random sectors and waits for it.
  task program_page(int die, int row);
    bnf_desc p;
    p = env.new_program(RING_HOST_WR, die, row);
    run_one(p);
  endtask

  // Whether a probe of codeword cw matches the wanted outcome: tier, retry steps (-1: any),
  // corrected by a decoder (the first decoder that succeeded), CRC mismatch.
  function bit outcome_is(bnf_tlm_pred p, int tier, int retry, bit dec_ok, bit crc);
    bit ok;
    ok = (p.cw_status[0] == ST_OK) || p.cw_crc[0];
    return p.cw_tier[0] == tier && (retry < 0 || p.cw_retry[0] == retry) && ok == dec_ok &&
        p.cw_crc[0] == crc;
  endfunction

  // Tries the candidate settings of (die, row) in order until the model predicts the wanted
  // outcome for codeword cw of code `code`; the test fails when none does (a case that cannot
  // be set up).
  function bit search_page(string what, int die, int row, int cw, const ref page_err_t cand[$],
                           input int tier, input int retry, input bit dec_ok, input bit crc,
                           input int code = 0);
    foreach (cand[i]) begin
      bnf_tlm_pred p;
      env.err.set_sigma(die, row, cand[i].sigma);
      env.err.set_optimum(die, row, cand[i].opt);
      p = env.model.probe_cw(die, row, cw, code);
      bnf_report::info(1, name, $sformatf(
                       "%s: die %0d row %05h sigma %0.3f optimum %0d -> %s",
                       what,
                       die,
                       row,
                       cand[i].sigma,
                       cand[i].opt,
                       p.sprint()
                       ));
      if (outcome_is(p, tier, retry, dec_ok, crc)) return 1'b1;
    end
    fail($sformatf(
         "%s: no candidate setting gives tier %0d retry %0d ok %0d crc %0d",
         what,
         tier,
         retry,
         dec_ok,
         crc
         ));
    return 1'b0;
  endfunction

  // Submits a read of cw_count codewords from cw_start (kept for check_log).
  task submit_read(int die, int row, int cw_start, int cw_count);
    bnf_desc r;
    r = env.new_read(RING_HOST_RD, die, row, cw_start, cw_count);
    env.submit(r);
    rd_cmds.push_back(r);
  endtask

  // Every read that completed with a failure has one error-log record with its address and the
  // decode history the model predicted (Registers, "Error log"); the log holds nothing else.
  task check_log();
    logic [127:0] recs[$];
    int n_fail;
    env.fw.read_log(recs);
    n_fail = 0;
    foreach (rd_cmds[i]) begin
      bnf_desc d;
      bnf_tlm_pred p;
      bnf_cpl c;
      logic [127:0] exp;
      logic [127:0] mask;
      int found;
      d = rd_cmds[i];
      if (!env.cpl_of.exists(int'(d.cid))) continue;
      c = env.cpl_of[int'(d.cid)];
      if (c.status() == ST_OK) continue;
      n_fail++;
      p = pred_of(d);
      if (p == null) begin
        fail($sformatf("no prediction for %s", d.sprint()));
        continue;
      end
      exp = '0;
      exp[15:0] = d.cid;
      exp[23:16] = p.status;
      exp[31:24] = 8'(c.tag());
      exp[51:32] = d.row;
      exp[59:52] = 8'(d.die);
      exp[61:60] = 2'(d.ring);
      exp[71:64] = p.fail_mask;
      exp[74:72] = p.info[8:6];
      exp[78:75] = p.info[12:9];
      exp[84:79] = p.info[5:0];
      exp[85] = p.info[15];
      mask = '0;
      mask[86:0] = '1;
      found = -1;
      foreach (recs[j]) if (recs[j][15:0] == d.cid) found = j;
      if (found < 0) begin
        fail($sformatf("no error-log record for %s (status %02h)", d.sprint(), c.status()));
        continue;
      end
      if (((recs[found] ^ exp) & mask) != 0)
        fail($sformatf(
             "error-log record %032h of %s, expected %032h under mask %032h",
             recs[found],
             d.sprint(),
             exp,
             mask
             ));
      else
        bnf_report::info(1, name, $sformatf(
                         "error-log record of cid %04h: tier %0d retry %0d iter %0d crc %0d",
                         d.cid,
                         recs[found][74:72],
                         recs[found][78:75],
                         recs[found][84:79],
                         recs[found][85]
                         ));
    end
    if (recs.size() != n_fail)
      fail($sformatf("%0d error-log records, expected %0d", recs.size(), n_fail));
  endtask

  function bnf_tlm_pred pred_of(bnf_desc d);
    foreach (env.sb.done_q[j]) if (env.sb.done_q[j].d == d) return env.sb.done_q[j];
    return null;
  endfunction

  // One MEASURE line per case: the command's completion and its predicted codeword outcomes,
  // which the scoreboard has confirmed.
  function void measure(string what, bnf_desc d);
    bnf_tlm_pred p;
    p = pred_of(d);
    if (p == null || !env.cpl_of.exists(int'(d.cid))) begin
      fail($sformatf("%s: %s has no completion", what, d.sprint()));
      return;
    end
    $display("MEASURE %s %s: %s; completion %s", name, what, p.sprint(),
             env.cpl_of[int'(d.cid)].sprint());
  endfunction

  // The decode counters (DEC_TIER[t]: codewords decoded at tier t; DEC_UNCORR; the
  // uncorrectable count of DIE_ERR[d]) against the predicted outcomes of the test's reads. They
  // count from the block's reset and nothing else reads in these tests.
  task check_counters();
    int exp_tier[4];
    int exp_unc;
    int exp_die[int];
    logic [31:0] v;
    exp_tier = '{0, 0, 0, 0};
    exp_unc  = 0;
    foreach (rd_cmds[i]) begin
      bnf_tlm_pred p;
      p = pred_of(rd_cmds[i]);
      if (p == null) continue;
      if (!exp_die.exists(p.d.die)) exp_die[p.d.die] = 0;
      for (int k = 0; k < p.n_cw; k++) begin
        if (p.cw_status[k] == ST_UNCORR) begin
          exp_unc++;
          exp_die[p.d.die]++;
        end else begin
          exp_tier[p.cw_tier[k]]++;
        end
      end
    end
    for (int t = 0; t < 4; t++) begin
      env.fw.rd(R_DEC_TIER + 16'(4 * t), v);
      if (int'(v) != exp_tier[t])
        fail($sformatf("DEC_TIER[%0d] %0d, expected %0d", t, v, exp_tier[t]));
    end
    env.fw.rd(R_DEC_UNCORR, v);
    if (int'(v) != exp_unc) fail($sformatf("DEC_UNCORR %0d, expected %0d", v, exp_unc));
    foreach (exp_die[d]) begin
      env.fw.rd(R_DIE_ERR + 16'(4 * d), v);
      if (int'(v[23:16]) != exp_die[d])
        fail($sformatf("DIE_ERR[%0d] uncorrectable count %0d, expected %0d", d, v[23:16], exp_die[d]
             ));
    end
    $display("MEASURE %s decode counters: tier 0..3 %0d %0d %0d %0d, uncorrectable %0d", name,
             exp_tier[0], exp_tier[1], exp_tier[2], exp_tier[3], exp_unc);
  endtask

  // The per-codeword checks ran for every codeword read.
  function void check_counts(int n_cw);
    if (env.sb.n_cw_checked != n_cw)
      fail($sformatf(
           "%0d codewords checked against the decode history, expected %0d",
           env.sb.n_cw_checked,
           n_cw
           ));
    // (no monitor is bound in the gate-level run: bnf_dec_track, MON_BOUND)
    if (bnf_dec_track::MON_BOUND && env.sb.trk.n_events == 0)
      fail("the decode monitor recorded no event");
  endfunction

endclass
