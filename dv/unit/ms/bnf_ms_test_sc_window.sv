// ms_sc_window: a header word 0 written between the combiner's and the decoder's acceptance of a
// pair on a code never loaded ("Soft-read combiner (bnf_ldpc_soft)", "Pair record"; "Layered
// min-sum decoder (bnf_ldpc_ms)", "Codeword contexts"). The last code's image is written through
// the register file without its header word 0, so the code stays never loaded (n_b = 0). Each
// round fills both decoder contexts with a heavy hard job on a loaded code (four times the
// specification's hard error count: it runs to the iteration limit), then offers a pair on the
// never-loaded code: the combiner takes it at once, the decoder waits for a free context. While
// it waits, header word 0 of the code (the image's, n_b nonzero) is written through the register
// file: the write must be accepted and broadcast, and the decoder must still be waiting after
// it. The pair must then end as the combiner decided at its acceptance: no read request on any
// combiner port, no LLR beat, ok = 0 and iter = 0 within UNLOADED_RES cycles of the decoder's
// acceptance, nothing written; the heavy jobs as the model decodes them. A round then writes
// header word 0 with n_b = 0, making the code never loaded again. Round 0 offers a hard pair,
// round 1 a soft one. Finally every code, the last one loaded by the window write, runs through
// the combiner as the model decodes it. A pair split between the two units would leave the
// decoder waiting for a stream, which the cycle watchdog reports.
class bnf_ms_test_sc_window extends bnf_ms_test_sc_unloaded;
  localparam int ROUNDS = 2;
  localparam int WAIT_MAX = 100000;  // cycles for the combiner to take the pair

  int next_c;
  bit next_soft;
  int unsigned next_nerr;
  string next_kind;
  int unsigned n_window;  // header writes that landed between the two acceptances

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new(ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif, "ms_sc_window");
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    if (phase == 2) begin
      super.pick(k, c, kind, is_soft, nerr);
    end else begin
      c = next_c;
      kind = next_kind;
      is_soft = next_soft;
      nerr = next_nerr;
    end
  endfunction

  // One job made from next_*, handed to both drivers.
  task submit_one(int c, string kind, bit is_soft, int unsigned nerr);
    next_c = c;
    next_kind = kind;
    next_soft = is_soft;
    next_nerr = nerr;
    fill(n_made + 1);
  endtask

  // Writes code c's image through the register file except header word 0 (the code stays as
  // it was: a code is usable only once word 0 is written after its entries).
  task load_body_apb(int c);
    int unsigned n = codes.img_len[c];
    string why = loader.check(codes, c, CTAB_WORDS);
    if (why != "") fail(why);
    if (n > (1 << loader.aw)) n = 1 << loader.aw;
    apb_write(bnf_tb_apb_driver::A_CTAB_SEL, (32'(1) << 16) | 32'(c), 1'b0, "CTAB_SEL");
    for (int unsigned a = 1; a < n && n_fail == 0; a++)
      apb_write(bnf_tb_apb_driver::A_CTAB_DATA, codes.img[c][a], 1'b0, $sformatf(
                "code %0d word %0d", c, a));
    repeat (CTAB_SETTLE) @(negedge ctl.clk);
    progress();
  endtask

  // Header word 0 of code c through the register file; must be accepted and broadcast once.
  task write_header(int c, bit [31:0] w0, string what);
    int unsigned b0 = apb.n_bcast;
    apb_write(bnf_tb_apb_driver::A_CTAB_SEL, 32'(c), 1'b0, "CTAB_SEL of the header");
    apb_write(bnf_tb_apb_driver::A_CTAB_DATA, w0, 1'b0, $sformatf("code %0d %s", c, what));
    @(negedge ctl.clk);
    n_checks++;
    if (apb.n_bcast != b0 + 1 || int'(apb.last_code) != c || apb.last_addr != '0 ||
        apb.last_data != w0)
      fail($sformatf("header word 0 of code %0d (%s): %0d broadcasts", c, what, apb.n_bcast - b0));
  endtask

  task round(int r);
    int unsigned k0 = n_made;
    int unsigned waited = 0;
    bit is_soft = (r % 2 == 1);
    window = 3;
    // both contexts decode a heavy job
    submit_one(0, "heavy", 1'b0, 4 * ms_errors(0));
    submit_one(NUM_CODES > 2 ? 1 : 0, "heavy", 1'b0, 4 * ms_errors(NUM_CODES > 2 ? 1 : 0));
    while (jdrv.n_sent < k0 + 2 && n_fail == 0) step();
    // the pair on the code never loaded: the combiner takes it, the decoder cannot yet
    submit_one(cu, "window", is_soft, 0);
    while (scdrv.n_sent < k0 + 3 && waited < WAIT_MAX && n_fail == 0) begin
      step();
      waited++;
    end
    n_checks++;
    if (scdrv.n_sent < k0 + 3 || jdrv.n_sent != k0 + 2) begin
      fail($sformatf(
           "round %0d: combiner took %0d jobs, decoder %0d: no window open",
           r,
           scdrv.n_sent - k0,
           jdrv.n_sent - k0
           ));
      return;
    end
    write_header(cu, codes.img[cu][0], "header word 0 between the acceptances");
    n_checks++;
    if (jdrv.n_sent == k0 + 2 && by_id.num() == 3) n_window++;
    else fail($sformatf("round %0d: the decoder took the pair before the header write ended", r));
    // later jobs on the code find it loaded; this pair ends as the combiner decided
    loaded[cu] = 1'b1;
    wait_idle(20);
    if (n_fail != 0) return;
    write_header(cu, 32'h0, "header word 0 with n_b = 0");
    repeat (CTAB_SETTLE) @(negedge ctl.clk);
    loaded[cu] = 1'b0;
    report_round(r, is_soft);
  endtask

  function void report_round(int r, bit is_soft);
    $display("%s", $sformatf("INFO: %s: round %0d: %s pair, header written in the window", name, r,
                             is_soft ? "soft" : "hard"));
  endfunction

  virtual task body();
    set_stalls(10, 4);
    cu = NUM_CODES - 1;
    skip_load[cu] = 1'b1;
    start();
    if (n_fail != 0) return;
    if (apb == null) begin
      fail("no APB driver: the tb top has no register file");
      return;
    end
    load_body_apb(cu);
    phase = 0;
    for (int r = 0; r < ROUNDS && n_fail == 0; r++) round(r);
    if (n_fail != 0) return;
    // every code through the combiner, the last one loaded by its header word 0
    write_header(cu, codes.img[cu][0], "header word 0, code idle");
    repeat (CTAB_SETTLE) @(negedge ctl.clk);
    loaded[cu] = 1'b1;
    phase = 2;
    window = 2;
    run_jobs(2 * NUM_CODES);
    report();
    $display("%s", $sformatf({"INFO: %s: %0d header writes between the acceptances, %0d jobs on ",
                              "the code never loaded (%0d soft), %0d beats"}, name, n_window,
                               n_unl, n_unl_soft, n_beats));
    n_checks += 3;
    if (n_window != ROUNDS)
      fail($sformatf("%0d of %0d header writes between the acceptances", n_window, ROUNDS));
    if (n_cw != n_cw_exp || exp_beats.size() != 0)
      fail($sformatf(
           "%0d combiner streams ended, %0d expected, %0d beats missing",
           n_cw,
           n_cw_exp,
           exp_beats.size()
           ));
    if (n_unl != ROUNDS || n_unl_soft != ROUNDS / 2)
      fail($sformatf(
           "%0d jobs (%0d soft) on the code never loaded, %0d expected", n_unl, n_unl_soft, ROUNDS
           ));
  endtask
endclass
