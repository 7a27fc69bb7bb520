// read_throughput: 4 KiB random reads at full queue depth over every die; PHY data-busy.
//
// The requirements' first target: 4 KiB random reads (two codewords) at queue depth 64 over all
// 32 dies (uniform random die, random page, fixed seed), die-model tR of 5,000 PHY cycles, the
// timing registers at their reset values, sparse bit errors that bit-flip decoding corrects
// (fixed-count mode, +ERRORS=<n> per codeword, default 4), no AXI backpressure beyond the memory
// model's default latency. Pages are placed on the dies through the die model's backdoor, as the
// reference model encodes them, so the run spends its time on reads; the scoreboard checks every
// sector. Steady-state window: it opens at completion 2 x QD (128) and closes at the last
// submission, and at least 1,024 reads must complete inside it (else the test fails). The PHY
// bus monitors (bnf_phy_bus_mon) classify every PHY cycle of the window; the figure is the
// aggregate PHY data-busy fraction, data cycles summed over the channels over their PHY cycles:
// `MEASURE phy_data_busy_pct <aggregate> target >= 90`, the lowest channel beside it as
// information and one MEASURE line per cycle class. Fails below 90% at enterprise-8ch, when a
// channel's data cycles and its PHY_WORDS counter disagree by more than the words in flight at
// the window's ends, and on any data-phase pause of a bus engine (ph_pause), which must never
// happen in the throughput tests. +READS=<n> sets the number of reads. At boot-2ch (8 tags,
// 4 dies) the same run is shorter, its window opens at completion 16, and it has no target.
class bnf_test_read_throughput extends bnf_test_phy_busy_base;

  localparam int T_R = 5000;
  localparam int PAGES_PER_DIE = 4;
  localparam int MIN_WINDOW_READS = 1024;

  // Decoder occupancy over the window (core cycles): each bit-flip decoder not ready for a job,
  // and a job waiting with every decoder busy.
  bit dec_on;
  longint unsigned dec_cycles;
  longint unsigned dec_busy[NUM_BF];
  longint unsigned dec_wait;

  function new(bnf_env env);
    super.new("read_throughput", env);
  endfunction

  // A page written as the block would program it, through the die model's backdoor.
  function void preload(int die, int row);
    bnf_desc d;
    byte unsigned img[];
    d = env.new_desc(DOP_PROGRAM, RING_HOST_WR, die);
    d.row = row[19:0];
    d.cw_count = env.fw.cw_per_page;
    d.data = new[SECTOR_DATA_BYTES * d.cw_count];
    d.meta = new[SECTOR_META_BYTES * d.cw_count];
    foreach (d.data[i]) d.data[i] = env.rng.byte8();
    foreach (d.meta[i]) d.meta[i] = env.rng.byte8();
    env.model.encode_page(d, img);
    env.model.img[env.model.key(die, row)] = img;
    env.dies[die].pages[row] = img;
  endfunction

  virtual task body();
    int qd;
    int n_reads;
    int n_sub;
    int n_open;
    int n_cpl_in;
    int rows[NUM_DIES][PAGES_PER_DIE];
    logic [31:0] w0[NUM_CH];
    logic [31:0] w1[NUM_CH];
    longint unsigned pc0[NUM_CH];
    longint unsigned pc1[NUM_CH];
    bit win_open;
    real agg;
    env.set_array_times(T_R, 1500, 2500);
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = plusarg_int("ERRORS", 4);
    qd = (NUM_TAGS < 64) ? NUM_TAGS : 64;
    // The window needs 1,024 completions after the first 2 x QD, and the last QD reads
    // submitted are still outstanding when it closes.
    n_reads = plusarg_int("READS", (NUM_DIES >= 32) ? MIN_WINDOW_READS + 3 * qd + 24 : 64);
    init_env();
    if (failed()) return;
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int p = 0; p < PAGES_PER_DIE; p++) begin
        rows[d][p] = env.make_row(env.rng.range(16, 4000), env.rng.range(0, 255));
        preload(d, rows[d][p]);
      end
    end
    env.start_bus_mon();
    n_pause = 0;
    mon_on  = 1'b1;
    fork
      pause_monitor();
      dec_monitor();
    join_none
    n_sub = 0;
    n_open = 0;
    win_open = 1'b0;
    while (n_sub < n_reads && !failed()) begin
      if (!win_open && env.sb.n_cpl >= 2 * qd) begin
        read_words(w0, pc0);
        foreach (env.bus_mon[c]) begin
          env.bus_mon[c].clear();
          env.bus_mon[c].on = 1'b1;
        end
        dec_on   = 1'b1;
        n_open   = env.sb.n_cpl;
        win_open = 1'b1;
      end
      if (env.sb.pend.size() < qd) begin
        bnf_desc d;
        int die;
        die = env.rng.range(0, NUM_DIES - 1);
        d = env.new_read(
            RING_HOST_RD,
            die,
            rows[die][env.rng.range(
                0, PAGES_PER_DIE-1
            )],
            2 * env.rng.range(
                0, env.fw.cw_per_page / 2 - 1
            ),
            2
        );
        env.submit(d);
        n_sub++;
      end else begin
        env.wait_cycles(8);
      end
    end
    if (!win_open) begin
      fail($sformatf("the last read was submitted before completion %0d: no window", 2 * qd));
      return;
    end
    foreach (env.bus_mon[c]) env.bus_mon[c].on = 1'b0;
    dec_on = 1'b0;
    read_words(w1, pc1);
    n_cpl_in = env.sb.n_cpl - n_open;
    wait_all(2_000_000);
    if (failed()) return;
    $display("MEASURE read_throughput_window_reads %0d (%s, completions inside the window)",
             n_cpl_in, env.cfg_name);
    agg = bnf_phy_bus_mon::report(env.bus_mon, "phy_data_busy_pct", env.cfg_name, NUM_DIES >= 32);
    report_dec();
    check_counters(w0, w1);
    report_pause();
    if (NUM_DIES >= 32 && n_cpl_in < MIN_WINDOW_READS)
      fail($sformatf(
           "%0d reads completed inside the window, at least %0d needed", n_cpl_in, MIN_WINDOW_READS
           ));
    if (NUM_DIES >= 32 && agg < 90.0)
      fail($sformatf(
           "target missed: PHY data-busy %.1f%% < 90%% (aggregate of %0d channels)", agg, NUM_CH));
    if (env.sb.n_sectors_checked != 2 * n_reads)
      fail($sformatf("%0d sectors checked, expected %0d", env.sb.n_sectors_checked, 2 * n_reads));
  endtask

  // Reads the bit-flip decoders' job handshake of bnf_top (an internal name: bf_job_valid and
  // bf_job_ready between the recovery controller and the decoders).
  task dec_monitor();
`ifdef BNF_GLS
    gls_unavailable("dec_monitor");
`else
    forever begin
      @(env.ctl_vif.cb);
      if (dec_on) begin
        logic [NUM_BF-1:0] v;
        logic [NUM_BF-1:0] r;
        v = bnf_tb.u_dut.bf_job_valid;
        r = bnf_tb.u_dut.bf_job_ready;
        dec_cycles++;
        for (int b = 0; b < NUM_BF; b++) if (r[b] !== 1'b1) dec_busy[b]++;
        if (v != '0 && r == '0) dec_wait++;
      end
    end
`endif
  endtask

  function void report_dec();
    for (int b = 0; b < NUM_BF; b++)
    $display(
        "MEASURE read_throughput_bf%0d_busy_pct %.1f (%s, core cycles not ready for a job)",
        b,
        100.0 * real'(dec_busy[b]) / real'(dec_cycles),
        env.cfg_name
    );
    $display("MEASURE read_throughput_bf_job_wait_pct %.1f (%s, a job waiting, every decoder busy)",
             100.0 * real'(dec_wait) / real'(dec_cycles), env.cfg_name);
  endfunction

  // The register file's PHY_WORDS counters against the monitors' data cycles: they count the same
  // words at the two ends of the PHY adapter, so they may differ by the words in flight at the
  // window's ends (the landing and read FIFOs, 32 words, at each end).
  function void check_counters(logic [31:0] w0[NUM_CH], logic [31:0] w1[NUM_CH]);
    for (int c = 0; c < NUM_CH; c++) begin
      longint d;
      d = longint'(w1[c] - w0[c]) - longint'(env.bus_mon[c].data_cycles());
      if (d > 64 || d < -64)
        fail($sformatf(
             "channel %0d: PHY_WORDS rose by %0d, the bus monitor saw %0d data cycles",
             c,
             w1[c] - w0[c],
             env.bus_mon[c].data_cycles()
             ));
    end
  endfunction

endclass
