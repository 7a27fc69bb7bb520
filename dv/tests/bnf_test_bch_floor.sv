// bch_floor: the outer BCH code lowers the error floor (the Outer BCH code page, "Recovery with
// BCH"): the same fixed-seed sectors read with BCH_CTRL.en clear and set, at iteration limits
// low enough that the LDPC decoders leave residual errors.
//
// The configuration's BCH-enabled code sits in the last code slot; +PAGES pages of it (default
// 2) are programmed on different dies. The die model flips exactly N bits per codeword at hashed
// positions, the same at every read offset used (the first read, and the soft read's three
// reads at offsets 0, -3 and +3), so every re-read returns the same bits; the bit-flip decoders
// stop after +BF_MAX_ITER passes (default 2), the min-sum decoder after +MS_MAX_ITER iterations
// (default 3), and the retry ladder has no step (RETRY_STEPS = 0: bit-flip, hard min-sum, soft
// min-sum, then uncorrectable). Two phases, N = +ERR_A and +ERR_B; by default the first N is
// the one among 40, 48, 56 and 64 for which the model's probes (BCH on, before any read) find
// the most codewords left with 1 to t residual errors, and the second is 8 more. In each phase
// every page is read whole with BCH off, then with BCH on. Every completion, decoder run,
// report and sector is checked against the reference model (which runs the BCH step of the
// page with the outer BCH model when BCH_CTRL.en is set), and the model also counts, per
// codeword, the residual errors that each checked decoder result leaves in the covered and BCH
// parity bits against the programmed codeword.
//
// Before the reads, the model's own probes of every codeword at each candidate N (printed as
// MEASURE lines: the model's uncorrectable codewords with BCH off and on, and those left with
// 1 to t residual errors) must predict
// each codeword at 1 to t residual errors good with its programmed data and metadata (a check
// of the model's BCH step against the program, not against the design).
//
// The test fails unless, with BCH on, every codeword for which some checked decoder result left
// 1 to t residual errors completes good with the sector's programmed data and metadata in host
// memory (checked against the program's own data, besides the scoreboard); and unless at least
// a quarter of the codewords are in that set (otherwise the stimulus does not reach the floor
// it is meant to measure). Register checks: BCH_CTRL's reset value 1 and its read-back after
// each write; BCH_CORR, BCH_FAIL and BCH_BITS unchanged by the reads with BCH off; PERF_CTRL's
// clear before each BCH-on batch brings all four counters to zero; after it the four counters
// equal the model's. BCH_SYN_NZ is not compared after the BCH-off reads: the Registers section
// does not say whether the syndrome checks count while the engine is disabled.
//
// MEASURE lines: per phase and in all, the codewords read, those completing uncorrectable with
// BCH off and with BCH on (from the completions' failed-codeword masks), and those that LDPC
// left with 1 to t residual errors (from the model), with the model's predictions beside them.
class bnf_test_bch_floor extends bnf_test_bch_base;

  function new(bnf_env env);
    super.new("bch_floor", env);
  endfunction

  // N errors per codeword region at every read offset of the test.
  function void set_errors(int n);
    env.err.fixed_n.delete();
    env.err.fixed_n[0]  = n;
    env.err.fixed_n[-3] = n;
    env.err.fixed_n[3]  = n;
  endfunction

  // Whether prediction q (one codeword) is good with the data and metadata of codeword cw of
  // program w.
  function bit pred_is_programmed(bnf_tlm_pred q, bnf_desc w, int cw);
    if (q.cw_status[0] != ST_OK) return 1'b0;
    for (int b = 0; b < SECTOR_DATA_BYTES; b++)
    if (q.exp_data[b] != w.data[SECTOR_DATA_BYTES*cw+b]) return 1'b0;
    for (int b = 0; b < SECTOR_META_BYTES; b++)
    if (q.exp_rec[b] != w.meta[SECTOR_META_BYTES*cw+b]) return 1'b0;
    return 1'b1;
  endfunction

  // The error count, among 40, 48, 56 and 64 per codeword, at which the model (BCH on) finds
  // the most codewords of the pages left with 1 .. t residual errors by a checked decoder
  // result (the lowest count on a tie). Probes change no state of the model.
  function int pick_errors(const ref bnf_desc w[$]);
    int cand[4];
    int best;
    int best_n;
    bit en;
    cand             = '{40, 48, 56, 64};
    best             = cand[0];
    best_n           = -1;
    en               = env.model.bch.en;
    env.model.bch.en = 1'b1;
    foreach (cand[k]) begin
      int n;
      int u_on;
      int u_off;
      n = 0;
      u_on = 0;
      u_off = 0;
      set_errors(cand[k]);
      foreach (w[p]) begin
        for (int i = 0; i < env.fw.cw_per_page; i++) begin
          bnf_tlm_pred q;
          env.model.bch.en = 1'b0;
          q = env.model.probe_cw(w[p].die, int'(w[p].row), i, cb);
          u_off += (q.cw_status[0] != ST_OK) ? 1 : 0;
          env.model.bch.en = 1'b1;
          q = env.model.probe_cw(w[p].die, int'(w[p].row), i, cb);
          u_on += (q.cw_status[0] != ST_OK) ? 1 : 0;
          n += q.elig_of(0) ? 1 : 0;
          // the model itself: a codeword at 1 .. t residual errors is predicted good with
          // the data and metadata that were programmed
          if (q.elig_of(0) && !pred_is_programmed(q, w[p], i))
            fail($sformatf(
                 "model: die %0d row %05h cw %0d at %0d errors, %0d residual: predicted %s, %s",
                 w[p].die,
                 w[p].row,
                 i,
                 cand[k],
                 q.resid_of(
                     0
                 ),
                 q.sprint(),
                 "expected good with the programmed data"
                 ));
        end
      end
      $display(
          "MEASURE bch_floor %s model: %0d errors per codeword, %0d codewords: %s", CFG_NAME,
          cand[k], w.size() * env.fw.cw_per_page,
          $sformatf(
              "uncorrectable with BCH off %0d, with BCH on %0d, left with 1..t residual errors %0d",
              u_off, u_on, n));
      if (n > best_n) begin
        best   = cand[k];
        best_n = n;
      end
    end
    env.model.bch.en = en;
    set_errors(0);
    return best;
  endfunction

  // Reads every page whole with BCH_CTRL.en = on; the reads in order of the pages.
  task read_pages(bit on, const ref bnf_desc w[$], ref bnf_desc rd[$]);
    rd.delete();
    foreach (w[p]) begin
      bnf_desc r;
      r = env.new_read(RING_HOST_RD, w[p].die, int'(w[p].row), 0, env.fw.cw_per_page, cb);
      env.submit(r);
      rd.push_back(r);
    end
    wait_all(plusarg_int("MAX_CYCLES", 8_000_000));
  endtask

  virtual task body();
    bnf_desc w[$];
    bnf_desc rd_off[$];
    bnf_desc rd_on[$];
    int errs[2];
    int t;
    int tot_cw;
    int tot_unc_off;
    int tot_unc_on;
    int tot_elig;
    int tot_elig_ok;
    int npages;
    for (int k = 0; k < 2; k++) begin
      logic [7:0] o;
      o = (k == 0) ? 8'hFD : 8'h03;
      env.fw.retry_set[k] = {8'h3C ^ 8'(k), 8'hA5, 8'h10 + 8'(k), o};
    end
    env.fw.retry_steps = 0;
    env.fw.soft_set = '{15, 0, 1};
    env.fw.bf_max_iter = plusarg_int("BF_MAX_ITER", 2);
    env.fw.ms_max_iter = plusarg_int("MS_MAX_ITER", 3);
    env.err.mode = ERR_FIXED;
    set_errors(0);
    env.sb.chk_cw = 1'b1;
    env.sb.trk.enable(1'b1);
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    errs[1] = plusarg_int("ERR_B", 0);
    npages = plusarg_int("PAGES", 2);
    t = BCH_T_MAX;
    init_env();
    if (failed()) return;
    check_ctrl_reset();
    load_bch_code();
    if (failed()) return;
    for (int p = 0; p < npages; p++) begin
      bnf_desc d;
      int row;
      row = env.make_row(env.rng.range(0, 4095), env.rng.range(0, 255));
      d   = env.new_program(RING_HOST_WR, die_striped(p), row, cb);
      env.submit(d);
      w.push_back(d);
    end
    wait_all(4_000_000);
    if (failed()) return;
    if (!$value$plusargs("ERR_A=%d", errs[0])) begin
      errs[0] = pick_errors(w);
    end
    if (errs[1] == 0) errs[1] = errs[0] + 8;
    tot_cw = 0;
    tot_unc_off = 0;
    tot_unc_on = 0;
    tot_elig = 0;
    tot_elig_ok = 0;
    foreach (errs[ph]) begin
      int n_cw;
      int unc_off;
      int unc_on;
      int p_unc_off;
      int p_unc_on;
      int elig;
      int elig_ok;
      set_errors(errs[ph]);
      // BCH off
      set_bch(1'b0);
      read_pages(1'b0, w, rd_off);
      if (failed()) return;
      check_bch_counters($sformatf("phase %0d after the reads with BCH off", ph), 1'b0);
      // BCH on, counters from zero
      clear_counters();
      set_bch(1'b1);
      read_pages(1'b1, w, rd_on);
      if (failed()) return;
      check_bch_counters($sformatf("phase %0d after the reads with BCH on", ph));
      n_cw = 0;
      unc_off = 0;
      unc_on = 0;
      p_unc_off = 0;
      p_unc_on = 0;
      elig = 0;
      elig_ok = 0;
      foreach (w[p]) begin
        bnf_tlm_pred q_off;
        bnf_tlm_pred q_on;
        bnf_cpl c_off;
        bnf_cpl c_on;
        logic [7:0] fm_off;
        logic [7:0] fm_on;
        bit have;
        q_off = pred_of(rd_off[p]);
        q_on  = pred_of(rd_on[p]);
        have  = q_off != null && q_on != null;
        have  = have && env.cpl_of.exists(int'(rd_off[p].cid));
        have  = have && env.cpl_of.exists(int'(rd_on[p].cid));
        if (!have) begin
          fail($sformatf("phase %0d page %0d: a read without prediction or completion", ph, p));
          return;
        end
        c_off  = env.cpl_of[int'(rd_off[p].cid)];
        c_on   = env.cpl_of[int'(rd_on[p].cid)];
        fm_off = c_off.fail_mask();
        fm_on  = c_on.fail_mask();
        for (int i = 0; i < env.fw.cw_per_page; i++) begin
          int resid;
          resid = q_on.resid_of(i);
          n_cw++;
          unc_off += fm_off[i];
          unc_on += fm_on[i];
          p_unc_off += q_off.fail_mask[i];
          p_unc_on += q_on.fail_mask[i];
          bnf_report::info(1, name, $sformatf(
                           "phase %0d die %0d row %05h cw %0d: residual %0d, BCH off %s, on %s",
                           ph,
                           w[p].die,
                           w[p].row,
                           i,
                           resid,
                           fm_off[i] ? "uncorrectable" : "good",
                           fm_on[i] ? "uncorrectable" : "good"
                           ));
          if (q_on.elig_of(i)) begin
            elig++;
            if (!fm_on[i] && c_on.status() inside {ST_OK, ST_UNCORR} && sector_is_programmed(
                    rd_on[p], i, w[p], i
                )) begin
              elig_ok++;
            end else begin
              fail($sformatf(
                   "phase %0d die %0d row %05h cw %0d: LDPC left %0d residual errors (t %0d); %s",
                   ph,
                   w[p].die,
                   w[p].row,
                   i,
                   resid,
                   t,
                   $sformatf(
                       "with BCH on expected good data (model: %s), got completion %s",
                       q_on.sprint(),
                       c_on.sprint()
                   )
                   ));
            end
          end
        end
      end
      $display(
          "MEASURE bch_floor %s phase %0d (%0d errors per codeword, %s): %s", CFG_NAME, ph,
          errs[ph], $sformatf("bf_max_iter %0d ms_max_iter %0d, t %0d", env.fw.bf_max_iter,
                              env.fw.ms_max_iter, t),
          $sformatf(
              "%0d codewords, uncorrectable with BCH off %0d, with BCH on %0d, %s", n_cw, unc_off,
              unc_on,
              $sformatf(
                  "LDPC left 1..t residual errors %0d (returned good %0d); model: off %0d, on %0d",
                  elig, elig_ok, p_unc_off, p_unc_on)));
      tot_cw += n_cw;
      tot_unc_off += unc_off;
      tot_unc_on += unc_on;
      tot_elig += elig;
      tot_elig_ok += elig_ok;
    end
    $display("MEASURE bch_floor %s all: %0d codewords, uncorrectable with BCH off %0d, %s",
             CFG_NAME, tot_cw, tot_unc_off,
             $sformatf(
                 "with BCH on %0d, LDPC left 1..t residual errors %0d, of them returned good %0d",
                 tot_unc_on, tot_elig, tot_elig_ok));
    if (4 * tot_elig < tot_cw)
      fail($sformatf(
           "only %0d of %0d codewords left with 1..%0d residual errors: the floor is not reached",
           tot_elig,
           tot_cw,
           t
           ));
    finish_regs();
  endtask

endclass
