// ctab_window: a code-table header write between the soft-read combiner's and the min-sum
// decoder's acceptance of a pair, at the top level (Soft-read combiner page, "Pair record";
// Layered min-sum decoder page, "Codeword contexts"; Recovery controller page, "Escalation").
//
// With the full ladder of bnf_test_rcv_base, pages of code 0 on every die but one are set so
// that the model predicts ladder step 1 for their first codeword (both hard decoders fail on the
// first read and at step 0): their hard min-sum decodes run to the iteration limit and keep both
// decoder contexts busy. Once a min-sum pair waits for the decoder, a one-codeword read of a
// page of the last code (cx), set the same way, is submitted on the remaining die. When its
// codeword's bit-flip job has been accepted, firmware writes header word 0 of cx with n_b = 0
// (retried while the code is busy: PSLVERR), so that the codeword's hard min-sum pair finds the
// code never loaded. When the combiner has taken that pair and the decoder has not, firmware
// writes the code's real header word 0 (accepted), which the decoder must not act on: the pair
// ends at once with ok = 0 and iter = 0, the recovery controller escalates as for any failed
// hard min-sum decode, and the ladder's re-reads find the code loaded again. The model's
// prediction of that one decode is changed to the specified ok = 0, iter = 0; the scoreboard
// then checks every command, sector and codeword (decoder runs, re-reads, report) against it.
// A pair split between the two units would leave the decoder waiting for a stream, and the
// read would never complete. The test fails when it cannot set the window up (the order of the
// two header writes and the two acceptances is checked).
class bnf_test_ctab_window extends bnf_test_rcv_base;

  int cx;
  longint t_bf_acc;  // cycle of the bit-flip acceptance of cx's codeword
  longint t_sc_acc;  // cycle of the combiner's first acceptance of a cx job after t_bf_acc
  longint t_ms_acc;  // cycle of the decoder's first acceptance of a cx job after t_bf_acc
  longint t_hdr_zero;  // broadcast of header word 0 with n_b = 0
  longint t_hdr_real;  // broadcast of the real header word 0
  bit watch_on;

  function new(bnf_env env);
    super.new("ctab_window", env);
  endfunction

  // Acceptances of code cx's jobs and the code-table broadcasts of cx's header word 0, sampled
  // at the falling edge (a valid and ready seen then transfer at the next rising edge).
  task watch();
`ifdef BNF_GLS
    gls_unavailable("watch");
`else
    forever begin
      @(negedge bnf_tb.clk);
      if (!watch_on) continue;
      for (int b = 0; b < NUM_BF; b++)
      if (t_bf_acc < 0 && bnf_tb.u_dut.bf_job_valid[b] && bnf_tb.u_dut.bf_job_ready[b] &&
          int'(bnf_tb.u_dut.bf_job_code[2*b+:2]) == cx)
        t_bf_acc = longint'(env.ctl_vif.cycle);
      if (t_bf_acc >= 0 && t_sc_acc < 0 && bnf_tb.u_dut.sc_job_valid &&
          bnf_tb.u_dut.sc_job_ready && int'(bnf_tb.u_dut.sc_job_code) == cx)
        t_sc_acc = longint'(env.ctl_vif.cycle);
      if (t_bf_acc >= 0 && t_ms_acc < 0 && bnf_tb.u_dut.ms_job_valid &&
          bnf_tb.u_dut.ms_job_ready && int'(bnf_tb.u_dut.ms_job_code) == cx)
        t_ms_acc = longint'(env.ctl_vif.cycle);
      if (bnf_tb.u_dut.ctab_wr_valid && int'(bnf_tb.u_dut.ctab_wr_code) == cx &&
          bnf_tb.u_dut.ctab_wr_addr == '0) begin
        if (bnf_tb.u_dut.ctab_wr_data[25:16] == '0) t_hdr_zero = longint'(env.ctl_vif.cycle);
        else t_hdr_real = longint'(env.ctl_vif.cycle);
      end
    end
`endif
  endtask

  // Waits until cond_cycles consecutive cycles see a min-sum job offered and not taken.
  task wait_decoder_full(int unsigned cond_cycles, int unsigned max_cycles, output bit ok);
`ifdef BNF_GLS
    ok = 1'b0;
    gls_unavailable("wait_decoder_full");
`else
    int unsigned run;
    run = 0;
    ok  = 1'b0;
    for (int unsigned n = 0; n < max_cycles && !failed(); n++) begin
      @(negedge bnf_tb.clk);
      if (bnf_tb.u_dut.ms_job_valid && !bnf_tb.u_dut.ms_job_ready) run++;
      else run = 0;
      if (run >= cond_cycles) begin
        ok = 1'b1;
        return;
      end
    end
`endif
  endtask

  // The specified result of the pair that found cx never loaded: the first hard min-sum decode
  // of the codeword ends with ok = 0 and iter = 0; the codeword's iteration count is the most of
  // its other decodes, and the command's with it.
  function void expect_empty_pair(bnf_desc r);
    bnf_tlm_pred p;
    int k;
    int it;
    p = null;
    foreach (env.sb.pend[i]) if (env.sb.pend[i].d == r) p = env.sb.pend[i];
    if (p == null) begin
      fail("the read of the window pair has no pending prediction");
      return;
    end
    k = -1;
    foreach (p.dec_hist[j]) if (k < 0 && ((p.dec_hist[j] >> 26) & 3) == 1) k = j;
    if (k < 0 || p.dec_hist[k][25]) begin
      fail($sformatf("the model does not predict a failed hard min-sum decode: %s", p.sprint()));
      return;
    end
    p.dec_hist[k] = p.dec_hist[k] & ~(32'h3F << 16);
    it = 0;
    foreach (p.dec_hist[j]) if (((p.dec_hist[j] >> 16) & 63) > it) it = (p.dec_hist[j] >> 16) & 63;
    p.cw_iter[0] = it;
    p.info[5:0]  = 6'(it);
    bnf_report::info(
        1, name, $sformatf(
        "window pair: the prediction now has %s", bnf_dec_track::sdec(p.dec_hist[k] & 32'h0FFF_FFFF)
        ));
  endfunction

  virtual task body();
    page_err_t cand[$];
    logic [31:0] good[CTAB_WORDS];
    logic [31:0] hdr_zero;
    int ny;
    int dx;
    int rx;
    int ry[$];
    int tries;
    bit err;
    bit ok;
    bnf_desc r;
    setup_ladder();
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    cx = NUM_CODES - 1;
    env.fw.read_code_image(env.fw.code_path(cx), good);
    hdr_zero   = good[0] & ~(32'h3FF << 16);
    t_bf_acc   = -1;
    t_sc_acc   = -1;
    t_ms_acc   = -1;
    t_hdr_zero = -1;
    t_hdr_real = -1;
    fork
      watch();
    join_none
    // pages of code 0 on dies 0 .. ny - 1, the page of cx on die dx
    ny = (NUM_DIES - 1 < 6) ? NUM_DIES - 1 : 6;
    dx = ny;
    for (int d = 0; d < ny; d++) begin
      ry.push_back(env.make_row(16 + 2 * d + env.rng.range(0, 1), env.rng.range(0, 255)));
      program_page(d, ry[d]);
      if (failed()) return;
    end
    rx = env.make_row(40 + env.rng.range(0, 1), env.rng.range(0, 255));
    run_one(env.new_program(RING_HOST_WR, dx, rx, cx));
    if (failed()) return;
    cand = '{
        '{0.35, OFFS[1]},
        '{0.30, OFFS[1]},
        '{0.33, OFFS[1]},
        '{0.37, OFFS[1]},
        '{0.28, OFFS[1]},
        '{0.39, OFFS[1]}
    };
    for (int d = 0; d < ny; d++)
      void'(search_page(
          $sformatf("code 0, die %0d", d), d, ry[d], 0, cand, TIER_RETRY, 2, 1'b1, 1'b0
      ));
    void'(search_page(
        $sformatf("code %0d, die %0d", cx, dx), dx, rx, 0, cand, TIER_RETRY, 2, 1'b1, 1'b0, cx
    ));
    if (failed()) return;
    env.fw.wr(R_CTAB_SEL, {3'd0, 13'd0, 14'd0, 2'(cx)});
    // keep the decoder busy, then the read of cx behind its pairs
    for (int d = 0; d < ny; d++) submit_read(d, ry[d], 0, env.fw.cw_per_page);
    wait_decoder_full(16, 2_000_000, ok);
    if (!ok) begin
      fail("no min-sum job waited for the decoder");
      return;
    end
    watch_on = 1'b1;
    r = env.new_read(RING_HOST_RD, dx, rx, 0, 1, cx);
    env.submit(r);
    rd_cmds.push_back(r);
    while (t_bf_acc < 0 && !failed()) env.wait_cycles(1);
    // header word 0 with n_b = 0: refused while the bit-flip decoder holds the codeword
    tries = 0;
    do begin
      env.fw.apb.write(R_CTAB_DATA, hdr_zero, 4'hF, err);
      tries++;
    end while (err && tries < 100_000 && !failed());
    if (err) begin
      fail("header word 0 with n_b = 0 refused 100,000 times");
      return;
    end
    if (tries > 1) env.fw.wr(R_ERR_STATUS, 32'h1 << 9);
    env.fw.wr(R_CTAB_SEL, {3'd0, 13'd0, 14'd0, 2'(cx)});
    // the pair finds the code never loaded; the real header goes in while the decoder waits
    while (t_sc_acc < 0 && !failed()) env.wait_cycles(1);
    if (t_hdr_zero < 0 || t_sc_acc <= t_hdr_zero) begin
      fail($sformatf(
           "the combiner took the pair of code %0d in cycle %0d, n_b = 0 written in %0d",
           cx,
           t_sc_acc,
           t_hdr_zero
           ));
      return;
    end
    if (t_ms_acc >= 0) begin
      fail("the decoder took the pair with the combiner (the test lost its window)");
      return;
    end
    env.fw.apb.write(R_CTAB_DATA, good[0], 4'hF, err);
    if (err) fail($sformatf("header word 0 of code %0d refused between the acceptances", cx));
    env.wait_cycles(2);
    if (t_hdr_real < 0 || (t_ms_acc >= 0 && t_ms_acc <= t_hdr_real)) begin
      fail($sformatf(
           "header written in cycle %0d, decoder took the pair in cycle %0d %s",
           t_hdr_real,
           t_ms_acc,
           "(the test lost its window)"
           ));
      return;
    end
    bnf_report::info(1, name, $sformatf(
                     "%s %0d; n_b = 0 in %0d (%0d tries); combiner %0d; header %0d; decoder %s",
                     "bit-flip job",
                     t_bf_acc,
                     t_hdr_zero,
                     tries,
                     t_sc_acc,
                     t_hdr_real,
                     (t_ms_acc < 0) ? "waiting" : $sformatf(
                         "%0d", t_ms_acc
                     )
                     ));
    expect_empty_pair(r);
    if (failed()) return;
    wait_all(plusarg_int("MAX_CYCLES", 4_000_000));
    if (failed()) return;
    if (t_ms_acc < 0) fail("the decoder never took the window pair");
    check_log();
    check_counters();
    check_counts(ny * env.fw.cw_per_page + 1);
    measure("window pair", r);
  endtask

endclass
