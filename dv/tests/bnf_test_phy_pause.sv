// phy_pause: the PHY_PAUSE counters against the pauses seen on the PHY bus.
//
// A bus engine pauses a data phase only when its FIFOs cannot keep up (PHY adapter, "Bus
// engine"): in data-out it issues a read strobe only while the landing FIFO's count plus the
// words in flight is below 16, so a PHY that answers later than that stalls the strobes. The
// PHY model of one channel (+PAUSE_CH=<c>, default the last) answers with a read latency of
// +PHY_LATENCY=<n> PHY cycles (default 40, the others keep theirs); every channel gets programs
// and page reads. A monitor per channel watches the PHY bus on its own: a stretch of PHY cycles
// with the read strobe low between two read strobes, with no other strobe and no chip-enable
// change in it, is a paused data phase; the adapter reports at most one pause per 4 PHY cycles
// (a pause starts a report when 4 PHY cycles have passed since the last one), and the monitor
// counts the reports by that rule. Expected: PHY_PAUSE[c] equals the monitor's count on every
// channel, the slow channel's count is not zero and every other channel's is zero; a
// PERF_CTRL clear brings them all to zero. The scoreboard checks every page and sector.
class bnf_test_phy_pause extends bnf_test_base;

  localparam logic [15:0] R_PHY_PAUSE = 16'h0960;  // + 4 * channel (the Registers page)
  localparam int REPORT_GAP = 4;  // PHY cycles from one pause report to the next, at least
  localparam int PAGES_SLOW = 3;  // pages read on the slow channel

  int          pause_ch;
  int unsigned n_reports  [NUM_CH];
  int unsigned n_stretch  [NUM_CH];
  int unsigned n_dout_seen[NUM_CH];

  function new(bnf_env env);
    super.new("phy_pause", env);
  endfunction

  // Counts pause reports on channel c from the PHY bus alone.
  task monitor(int c);
    longint unsigned                   cyc;
    longint                            last_report;
    bit                                in_burst;
    longint unsigned                   gap         [$];
    logic            [DIES_PER_CH-1:0] ce_q;
    cyc         = 0;
    last_report = -REPORT_GAP;
    in_burst    = 1'b0;
    ce_q        = '1;
    forever begin
      logic cle, ale, wen, ren;
      logic [DIES_PER_CH-1:0] ce_n;
      @(env.phy_vif[c].cb);
      cyc++;
      cle  = env.phy_vif[c].cb.cle === 1'b1;
      ale  = env.phy_vif[c].cb.ale === 1'b1;
      wen  = env.phy_vif[c].cb.wen === 1'b1;
      ren  = env.phy_vif[c].cb.ren === 1'b1;
      ce_n = env.phy_vif[c].cb.ce_n;
      if (env.phy_vif[c].cb.rst_n !== 1'b1 || ce_n !== ce_q || cle || ale || wen) begin
        // Not inside one die's data-out phase: a pending gap was not a pause.
        in_burst = 1'b0;
        gap.delete();
      end else if (ren) begin
        n_dout_seen[c]++;
        if (in_burst && gap.size() != 0) begin
          n_stretch[c]++;
          foreach (gap[i]) begin
            if (longint'(gap[i]) - last_report >= REPORT_GAP) begin
              n_reports[c]++;
              last_report = longint'(gap[i]);
            end
          end
        end
        gap.delete();
        in_burst = 1'b1;
      end else if (in_burst) begin
        gap.push_back(cyc);
      end
      ce_q = ce_n;
    end
  endtask

  task check_counters(string when, bit expect_zero);
    for (int c = 0; c < NUM_CH; c++) begin
      logic [31:0] v;
      int unsigned expected;
      env.fw.rd(R_PHY_PAUSE + 16'(4 * c), v);
      expected = expect_zero ? 0 : n_reports[c];
      bnf_report::info(1, name, $sformatf(
                       "%s: channel %0d PHY_PAUSE %0d, bus monitor %0d (%0d stretches)",
                       when,
                       c,
                       v,
                       expected,
                       n_stretch[c]
                       ));
      if (v !== 32'(expected))
        fail($sformatf(
             "%s: PHY_PAUSE[%0d] reads %0d, the PHY bus shows %0d pause reports",
             when,
             c,
             v,
             expected
             ));
    end
  endtask

  virtual task body();
    int lat;
    bnf_desc progs[$];
    bnf_desc reads[$];
    pause_ch = plusarg_int("PAUSE_CH", NUM_CH - 1);
    lat      = plusarg_int("PHY_LATENCY", 40);
    if (pause_ch < 0 || pause_ch >= NUM_CH) begin
      fail($sformatf("+PAUSE_CH=%0d: no such channel", pause_ch));
      return;
    end
    env.set_array_times(600, 2500, 3000);
    env.err.mode = ERR_ZERO;
    init_env();
    if (failed()) return;
    for (int c = 0; c < NUM_CH; c++) begin
      automatic int cc = c;
      fork
        monitor(cc);
      join_none
    end
    env.phys[pause_ch].latency = lat;
    // One page per channel, and more on the slow channel, each programmed then read in full.
    for (int c = 0; c < NUM_CH; c++) begin
      int n;
      n = (c == pause_ch) ? PAGES_SLOW : 1;
      for (int k = 0; k < n; k++) begin
        int die;
        int row;
        die = c * DIES_PER_CH + (k % DIES_PER_CH);
        row = env.make_row(env.rng.range(0, 4095), env.rng.range(0, 255));
        progs.push_back(env.new_program(RING_HOST_WR, die, row));
        reads.push_back(env.new_read(RING_HOST_RD, die, row, 0, env.fw.cw_per_page));
      end
    end
    foreach (progs[i]) env.submit(progs[i]);
    wait_all(4_000_000);
    if (failed()) return;
    foreach (reads[i]) env.submit(reads[i]);
    wait_all(4_000_000);
    if (failed()) return;
    // Let the last reports cross into the core clock.
    env.wait_cycles(200);
    if (n_reports[pause_ch] == 0)
      fail($sformatf(
           "channel %0d: no pause on the PHY bus with a read latency of %0d PHY cycles (%0d reads)",
           pause_ch,
           lat,
           n_dout_seen[pause_ch]
           ));
    for (int c = 0; c < NUM_CH; c++) begin
      if (c != pause_ch && n_reports[c] != 0)
        fail($sformatf(
             "channel %0d: %0d pauses on the PHY bus at the default read latency", c, n_reports[c]
             ));
      if (n_dout_seen[c] == 0) fail($sformatf("channel %0d: no data-out seen", c));
    end
    check_counters("after the reads", 1'b0);
    env.fw.wr(R_PERF_CTRL, 32'h1);
    env.wait_cycles(4);
    check_counters("after PERF_CTRL clear", 1'b1);
    if (env.sb.n_pages_checked != progs.size())
      fail($sformatf(
           "%0d pages checked on the dies, expected %0d", env.sb.n_pages_checked, progs.size()));
  endtask

endclass
