// bnf_test_phy_busy_base: the PHY data-busy measurement of the throughput tests.
//
// PHY data-busy per channel is the rise of the register file's PHY_WORDS[c] counter over a
// window, divided by the PHY cycles of that channel in the window. A test reads the counters
// and the PHY cycle counts at both ends of its window (read_words), then report_busy prints
// `MEASURE <key> <min over channels>` (with `target >= 90` when the target applies) and
// `MEASURE <key>_avg`, and fails when the target applies and a channel is below 90%.
// pause_monitor counts the core cycles with any bus engine's data-phase pause (ph_pause) while
// mon_on is set; report_pause fails on any, which must never happen in the throughput tests.
virtual class bnf_test_phy_busy_base extends bnf_test_base;

  int unsigned n_pause;
  bit mon_on;

  function new(string name, bnf_env env);
    super.new(name, env);
  endfunction

  task pause_monitor();
`ifdef BNF_GLS
    gls_unavailable("pause_monitor");
`else
    forever begin
      @(env.ctl_vif.cb);
      if (mon_on && bnf_tb.u_dut.ph_pause != '0) n_pause++;
    end
`endif
  endtask

  task read_words(ref logic [31:0] w[NUM_CH], ref longint unsigned pc[NUM_CH]);
    for (int c = 0; c < NUM_CH; c++) begin
      env.fw.rd(R_PHY_WORDS + 16'(4 * c), w[c]);
      pc[c] = env.phys[c].cycle;
    end
  endtask

  // Prints the per-channel figures and the MEASURE lines of key; fails a missed target.
  function void report_busy(string key, logic [31:0] w0[NUM_CH], logic [31:0] w1[NUM_CH],
                            longint unsigned pc0[NUM_CH], longint unsigned pc1[NUM_CH], bit target);
    real pct_min;
    real pct_sum;
    pct_min = 100.0;
    pct_sum = 0.0;
    for (int c = 0; c < NUM_CH; c++) begin
      real pct;
      pct = 100.0 * real'(w1[c] - w0[c]) / real'(pc1[c] - pc0[c]);
      bnf_report::info(1, name, $sformatf(
                       "channel %0d: %0d data words in %0d PHY cycles, %.1f%%",
                       c,
                       w1[c] - w0[c],
                       pc1[c] - pc0[c],
                       pct
                       ));
      if (pct < pct_min) pct_min = pct;
      pct_sum += pct;
    end
    if (target)
      $display(
          "MEASURE %s %.1f target >= 90 (%s, minimum over %0d channels)",
          key,
          pct_min,
          env.cfg_name,
          NUM_CH
      );
    else
      $display(
          "MEASURE %s %.1f (%s, minimum over %0d channels; no target)",
          key,
          pct_min,
          env.cfg_name,
          NUM_CH
      );
    $display("MEASURE %s_avg %.1f (%s)", key, pct_sum / NUM_CH, env.cfg_name);
    if (target && pct_min < 90.0)
      fail($sformatf("target missed: PHY data-busy %.1f%% < 90%% on a channel", pct_min));
  endfunction

  function void report_pause();
    if (n_pause != 0)
      fail($sformatf("%0d core cycles with a bus engine data-phase pause (ph_pause)", n_pause));
  endfunction

endclass
