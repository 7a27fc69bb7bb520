// program_throughput: sequential multi-plane programs; PHY data-busy over all channels.
//
// The requirements' last target: sequential multi-plane programs keep at least 90% of PHY data
// cycles busy at enterprise-8ch. Settings of this test: full pages of eight codewords per plane,
// every program paired with the same page of the other plane's block (Die scheduler,
// "Multi-plane pairing"), pages in order on every die, die-model program time 50,000 PHY cycles
// (ten times the requirements' tR of 5,000), no AXI backpressure beyond the memory model's
// default latency, the queue kept full (64 commands, or NUM_TAGS at boot-2ch). The firmware
// settings of a write-only workload (Test plan, "Multi-plane operations and cache reads"):
// consecutive page pairs go to consecutive channels (die ce of every channel, then ce + 1), so
// that the DMA, which stages in submission order, spreads the write slots over the channels;
// no tags kept for host reads (SQ0_ARB sq_tag_resv 0), so that all 64 tags carry programs; no
// read slot minimum beyond the progress reserve (POOL pool_read_min 0). The figure is the
// requirement's (Architecture page, "How the targets are met"): the register file's PHY_WORDS
// counters summed over all channels over the PHY cycles of all channels, in a steady-state
// window that opens once every die has completed two programs and closes at the last
// submission. The test prints `MEASURE prog_phy_data_busy_pct <figure> target >= 90`, the
// lowest channel beside it as information, and FAILS below 90% at enterprise-8ch; it fails on
// any data-phase pause of a bus engine (ph_pause) and, at enterprise-8ch, when fewer than half
// of the programs left as multi-plane programs. The breakdown (bnf_prog_gap_mon): per die,
// the gap from a program's end to the next data-in split into its parts, and the DMA's host
// read rate; printed as MEASURE lines.
// +PAGES=<n> sets the pages per plane and die. At boot-2ch the run is shorter and has no
// target. The scoreboard checks every programmed page image on the die. +XOR_MEMBERS=1 makes
// every program a stripe member (Cross-die XOR parity; context = die mod XOR_CTX, no parity
// programs), the knob that xor_prog_throughput compares against the run without stripes.
class bnf_test_program_throughput extends bnf_test_phy_busy_base;

  localparam int T_PROG = 50000;
  localparam int T_R = 5000;

  real last_pct;  // the figure of the last window (report_busy_sum)
  bit  target;
  int  qd;
  int  pages;

  function new(bnf_env env, string name = "program_throughput");
    super.new(name, env);
  endfunction

  virtual task body();
    bit xor_members;
    xor_members   = plusarg_int("XOR_MEMBERS", 0) != 0;
    env.fw.xor_en = xor_members;
    setup();
    if (failed()) return;
    run_window(xor_members, 40, "prog_phy_data_busy_pct");
  endtask

  // The settings of the run and the initialization.
  task setup();
    env.set_array_times(T_R, T_PROG, 20000);
    env.err.mode = ERR_ZERO;
    env.misalign = 1'b0;
    target = NUM_DIES >= 32;
    qd = (NUM_TAGS < 64) ? NUM_TAGS : 64;
    pages = plusarg_int("PAGES", target ? 4 : 6);
    // At boot-2ch (16 buffer slots, 3 kept as the progress reserve) a page is four codewords,
    // so that both programs of a pair can be staged at once.
    env.fw.cw_per_page = (BUF_SLOTS >= 64) ? 8 : 4;
    // A write-only workload keeps no read slots beyond the progress reserve (Buffer manager,
    // "Slot credits": a write leaves pool_read_min + PROG_MAX slots free) ...
    env.fw.pool_read_min = 0;
    init_env();
    if (failed()) return;
    // ... and no tags for host reads (ring 0 weight 8 as at reset, reserve 0).
    env.fw.wr(env.fw.sq_reg(RING_HOST_RD, SQ_ARB), {8'h00, 8'd0, 8'h00, 8'd8});
  endtask

  // One run of the sequential programs on blocks blk (plane 0) and blk + 1 (plane 1) of every
  // die, members of stripes when xor_members is set; its figure is printed under key and kept
  // in last_pct.
  task run_window(bit xor_members, int blk, string key);
    int n_progs;
    int pg0;
    int n_sub;
    int mp0;
    int n_mp;
    int next_pg[NUM_DIES];
    int next_pl[NUM_DIES];
    logic [31:0] w0[NUM_CH];
    logic [31:0] w1[NUM_CH];
    longint unsigned pc0[NUM_CH];
    longint unsigned pc1[NUM_CH];
    bit win_open;
    bnf_prog_gap_mon gap;
    logic [15:0] first_cids[NUM_DIES][$];
    n_progs = NUM_DIES * 2 * pages;
    pg0 = env.sb.n_pages_checked;
    mp0 = 0;
    foreach (env.dies[k]) mp0 += env.dies[k].n_mp_prog;
    foreach (next_pg[k]) begin
      next_pg[k] = 0;
      next_pl[k] = 0;
    end
    n_pause = 0;
    mon_on  = 1'b1;
    fork
      pause_monitor();
    join_none
    gap = new(env);
    gap.run();
    env.start_bus_mon();
    n_sub = 0;
    win_open = 1'b0;
    // Round robin over the dies, channels first (die ce of channels 0 .. NUM_CH - 1, then die
    // ce + 1), each die's pages in order, plane 0 then plane 1 of a page.
    while (n_sub < n_progs && !failed()) begin
      if (!win_open && two_done(first_cids)) begin
        read_words(w0, pc0);
        gap.set_on(1'b1);
        foreach (env.bus_mon[c]) begin
          env.bus_mon[c].clear();
          env.bus_mon[c].on = 1'b1;
        end
        win_open = 1'b1;
      end
      if (env.sb.pend.size() < qd) begin
        bnf_desc d;
        int k;
        k = (n_sub / 2) % NUM_DIES;
        k = (k % NUM_CH) * DIES_PER_CH + k / NUM_CH;
        d = env.new_program(RING_HOST_WR, k, env.make_row(blk + next_pl[k], next_pg[k]));
        if (xor_members) begin
          d.xmode = XMODE_MEMBER;
          d.xctx  = k % XOR_NCTX;
        end
        env.submit(d);
        gap.note_submit(k);
        if (first_cids[k].size() < 2) first_cids[k].push_back(d.cid);
        if (next_pl[k] == 1) next_pg[k]++;
        next_pl[k] = 1 - next_pl[k];
        n_sub++;
      end else begin
        env.wait_cycles(8);
      end
    end
    if (!win_open) begin
      fail("the last program was submitted before every die completed two: no window");
      return;
    end
    read_words(w1, pc1);
    gap.set_on(1'b0);
    foreach (env.bus_mon[c]) env.bus_mon[c].on = 1'b0;
    wait_all(6_000_000);
    if (failed()) return;
    n_mp = -mp0;
    foreach (env.dies[k]) n_mp += env.dies[k].n_mp_prog;
    bnf_report::info(1, name, $sformatf("%0d programs, %0d multi-plane programs", n_progs, n_mp));
    report_busy_sum(key, w0, w1, pc0, pc1, target);
    gap.report(env.cfg_name);
    // The bus classes of the PHY bus monitors (their data cycles are a cross-check of the
    // figure, which comes from the PHY_WORDS counters).
    void'(bnf_phy_bus_mon::report(env.bus_mon, "prog_bus_mon", env.cfg_name, 1'b0));
    $display("MEASURE prog_multiplane_pct %.1f (%s)", 200.0 * n_mp / n_progs, env.cfg_name);
    report_pause();
    // At boot-2ch eight tags over four dies leave no pair queued behind a die's program.
    if (target && 4 * n_mp < n_progs)
      fail($sformatf("%0d multi-plane programs of %0d plane pairs", n_mp, n_progs / 2));
    if (env.sb.n_pages_checked - pg0 != n_progs)
      fail($sformatf("%0d pages checked, expected %0d", env.sb.n_pages_checked - pg0, n_progs));
  endtask

  // Whether every die has completed the first two programs submitted to it.
  function bit two_done(ref logic [15:0] cids[NUM_DIES][$]);
    foreach (cids[k]) begin
      if (cids[k].size() < 2) return 1'b0;
      foreach (cids[k][i]) if (!env.completed.exists(int'(cids[k][i]))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The requirement's figure: data words summed over the channels over their PHY cycles summed,
  // the lowest channel beside it; fails below 90% when the target applies.
  function void report_busy_sum(string key, logic [31:0] w0[NUM_CH], logic [31:0] w1[NUM_CH],
                                longint unsigned pc0[NUM_CH], longint unsigned pc1[NUM_CH],
                                bit target);
    real   words;
    real   cycles;
    real   pct;
    real   pct_min;
    string tgt;
    words   = 0.0;
    cycles  = 0.0;
    pct_min = 100.0;
    for (int c = 0; c < NUM_CH; c++) begin
      real p;
      p = 100.0 * real'(w1[c] - w0[c]) / real'(pc1[c] - pc0[c]);
      bnf_report::info(1, name, $sformatf(
                       "channel %0d: %0d data words in %0d PHY cycles, %.1f%%",
                       c,
                       w1[c] - w0[c],
                       pc1[c] - pc0[c],
                       p
                       ));
      words += real'(w1[c] - w0[c]);
      cycles += real'(pc1[c] - pc0[c]);
      if (p < pct_min) pct_min = p;
    end
    pct = 100.0 * words / cycles;
    last_pct = pct;
    tgt = target ? " target >= 90" : "";
    $display("MEASURE %s %.1f%s (%s, %0d channels summed, %.0f PHY cycles of each)", key, pct, tgt,
             env.cfg_name, NUM_CH, cycles / NUM_CH);
    $display("MEASURE %s_min_ch %.1f (%s, lowest channel, information)", key, pct_min,
             env.cfg_name);
    if (target && pct < 90.0)
      fail($sformatf("target missed: PHY data-busy %.1f%% < 90%% over all channels", pct));
  endfunction

endclass
