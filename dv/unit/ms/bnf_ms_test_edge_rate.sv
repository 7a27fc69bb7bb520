// ms_edge_rate: edge updates per cycle with two codewords continuously in flight on code 0
// (the rate-0.903 code). Four jobs of four times the specification's hard error count at an
// iteration limit of 30 (the model runs each to the limit), no stalls. Once both contexts hold
// a loaded codeword, perf_clear is pulsed, and after one iteration's span of both codewords at
// full rate (2 * n_row / CPC cycles of the code) ms_edges_used is read: MEASURE
// ms_edge_updates_per_cycle <used / span> of CPC * Z (256 at enterprise-8ch), the possible edge
// updates of the window being span * CPC * Z from the code, not from the decoder. At
// enterprise-8ch the test fails below the requirements' 230 of 256; at boot-2ch the figure is
// printed without a target. Also checked: no result within the window, ms_edges_offered =
// CPC * Z_MAX per decoding cycle, used a multiple of Z and at most offered, the counters'
// figure against the testbench's own estimate (cross_check); every result against the model.
class bnf_ms_test_edge_rate extends bnf_ms_test_base;
  // The requirements' target at enterprise-8ch: edge updates per cycle of 256 possible.
  localparam real TARGET = 230.0;
  real counter_rate;  // edge updates per cycle from the decoder's counters
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_edge_rate", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    c = 0;
    kind = "limit";
    is_soft = 1'b0;
    nerr = 4 * ms_errors(c);
  endfunction

  task measure();
    int unsigned span = 2 * codes.n_row[0] / CPC;
    int unsigned per_cycle = CPC * codes.z[0];  // possible edge updates per cycle
    int unsigned res0;
    longint unsigned used;
    longint unsigned offered;
    real rate;
    // both contexts loaded: the second codeword's last beat accepted, plus the load latency
    while (llr.n_done < 2 && n_fail == 0) @(negedge ctl.clk);
    repeat (20) @(negedge ctl.clk);
    res0 = rmon.n_got;
    @(negedge ctl.clk);
    ctl.perf_clear = 1'b1;
    @(negedge ctl.clk);
    ctl.perf_clear = 1'b0;
    repeat (span) @(negedge ctl.clk);
    #(SAMPLE_DLY);
    used = 64'(ctl.perf_used);
    offered = 64'(ctl.perf_offered);
    rate = real'(used) / real'(span);
    counter_rate = rate;
`ifdef BNF_CFG_BOOT
    $display("MEASURE ms_edge_updates_per_cycle_boot %.1f of %0d", rate, per_cycle);
`else
    $display("MEASURE ms_edge_updates_per_cycle %.1f of %0d target >= %.0f", rate, per_cycle,
             TARGET);
    n_checks++;
    if (per_cycle != 256 || rate < TARGET)
      fail($sformatf(
           "%.1f edge updates per cycle of %0d possible (%0d in %0d cycles), target %.0f of 256",
           rate,
           per_cycle,
           used,
           span,
           TARGET
           ));
`endif
    $display("INFO: %s: %0d edge updates used of %0d possible (%0d offered) in %0d cycles", name,
             used, 64'(span) * 64'(per_cycle), offered, span);
    n_checks += 3;
    if (rmon.n_got != res0) fail("a result came within the measurement window");
    if (offered + 64'(2 * CPC * Z_MAX) < 64'(span * CPC * Z_MAX) ||
        offered > (64'(span) + 2) * 64'(CPC * Z_MAX))
      fail($sformatf(
           "ms_edges_offered %0d for a %0d-cycle window with both codewords decoding", offered, span
           ));
    if (used > offered || used % 64'(Z_MAX) != 0)
      fail($sformatf("ms_edges_used %0d with ms_edges_offered %0d", used, offered));
  endtask

  virtual task body();
    set_stalls(0, 1);
    window = 4;
    set.ms_max_iter = 30;
    start();
    if (n_fail != 0) return;
    fork
      run_jobs(4);
      measure();
    join
    if (n_fail == 0) cross_check();
    report();
  endtask

  // Estimate independent of the decoder's counters, from the code table, the model's iteration
  // counts and the result times: jobs 0 and 1 each update nv * Z edges per iteration (nv valid
  // row-major entries), all between job 0's last LLR beat and the later of their results (less its
  // write-back, if any). That window also holds job 1's load and the end where one codeword runs
  // alone, so the estimate lies a little below the two-in-flight figure; it must agree with the
  // counters' figure within a tenth of the maximum.
  function void cross_check();
    int unsigned nv = 0;
    longint t_start = longint'(llr.last_cycle[0]);
    longint t_end;
    bnf_tb_job last;
    real est;
    for (int e = 0; e < int'(codes.n_row[0]); e++) if (codes.row_entry(0, e) [30]) nv++;
    last = (pushed[0].done_cycle > pushed[1].done_cycle) ? pushed[0] : pushed[1];
    // a successful decode writes its information words back before its result
    t_end = last.done_cycle - (last.exp_iter > 0 ? longint'(codes.info_words(0)) : 0);
    est = real'(pushed[0].exp_iter + pushed[1].exp_iter) * real'(nv) * real'(codes.z[0]) /
        real'(t_end - t_start);
    $display("%s", $sformatf(
                       {"INFO: %s: testbench estimate %.1f edge updates per cycle (%0d + %0d ",
                        "iterations of %0d edges in %0d cycles)"}, name, est, pushed[0].exp_iter,
                         pushed[1].exp_iter, nv * codes.z[0], t_end - t_start));
    n_checks++;
    if (est > counter_rate + 0.1 * real'(CPC * Z_MAX) ||
        est < counter_rate - 0.1 * real'(CPC * Z_MAX))
      fail($sformatf(
           "the decoder's counters give %.1f edge updates per cycle, the testbench %.1f",
           counter_rate,
           est
           ));
  endfunction
endclass
