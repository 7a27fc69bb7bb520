// read_throughput: 4 KiB random reads at full queue depth over every die; PHY data-busy.
//
// The requirements' first target: 4 KiB random reads (two codewords) at queue depth 64 over all
// 32 dies, die-model tR of 5,000 PHY cycles, sparse bit errors that bit-flip decoding corrects
// (fixed-count mode, +ERRORS=<n> per codeword, default 4), no AXI backpressure beyond the memory
// model's default latency. Pages are placed on the dies through the die model's backdoor, as the
// reference model encodes them, so the run spends its time on reads; the scoreboard checks every
// sector. PHY data-busy per channel comes from the register file's PHY_WORDS counters over a
// window from the QD-th completion to the last issue, in PHY cycles of that channel. The test
// prints `MEASURE phy_data_busy_pct <min over channels> target >= 90` and the average, FAILS
// when any channel is below 90% at enterprise-8ch, and fails on any data-phase pause of a bus
// engine (ph_pause), which must never happen in the throughput tests. +READS=<n> sets the number
// of reads. At boot-2ch (8 tags, 4 dies) the same run is shorter and has no target.
class bnf_test_read_throughput extends bnf_test_phy_busy_base;

  localparam int T_R = 5000;
  localparam int PAGES_PER_DIE = 4;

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
    int rows[NUM_DIES][PAGES_PER_DIE];
    logic [31:0] w0[NUM_CH];
    logic [31:0] w1[NUM_CH];
    longint unsigned pc0[NUM_CH];
    longint unsigned pc1[NUM_CH];
    bit win_open;
    env.set_array_times(T_R, 1500, 2500);
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = plusarg_int("ERRORS", 4);
    qd = (NUM_TAGS < 64) ? NUM_TAGS : 64;
    n_reads = plusarg_int("READS", (NUM_DIES >= 32) ? 256 : 48);
    init_env();
    if (failed()) return;
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int p = 0; p < PAGES_PER_DIE; p++) begin
        rows[d][p] = env.make_row(env.rng.range(16, 4000), env.rng.range(0, 255));
        preload(d, rows[d][p]);
      end
    end
    n_pause = 0;
    mon_on  = 1'b1;
    fork
      pause_monitor();
    join_none
    n_sub = 0;
    win_open = 1'b0;
    while (n_sub < n_reads && !failed()) begin
      if (!win_open && env.sb.n_cpl >= qd) begin
        read_words(w0, pc0);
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
      fail($sformatf("the last read was issued before the %0d-th completion: no window", qd));
      return;
    end
    read_words(w1, pc1);
    wait_all(2_000_000);
    if (failed()) return;
    report_busy("phy_data_busy_pct", w0, w1, pc0, pc1, NUM_DIES >= 32);
    report_pause();
    if (env.sb.n_sectors_checked != 2 * n_reads)
      fail($sformatf("%0d sectors checked, expected %0d", env.sb.n_sectors_checked, 2 * n_reads));
  endtask

endclass
