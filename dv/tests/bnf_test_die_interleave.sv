// die_interleave: the dies of a channel overlap their array times on the shared bus.
//
// Every die of every channel gets a program, then a read of that page, then an erase of its
// block, each phase posted at once. A monitor per channel records the PHY bus segments (command
// bytes, the first data-in and data-out cycle of each die) and every die's ready/busy.
// Expected (Channel sequencer, "Arbitration and interleaving"): reads: every die's read command
// (30h) is on the bus before the first data-out of any die of the channel, so all array reads
// overlap, and all dies are busy at once; each die's data-out is one contiguous segment.
// Programs: each die's data-in starts while the die programmed before it is still busy (its
// program overlaps the next page's data transfer), each die's data-in is one contiguous segment.
// Erases: all dies of the channel busy at once. The scoreboard checks every page and sector.
class bnf_test_die_interleave extends bnf_test_base;

  localparam int T_R = 3000;
  localparam int T_PROG = 12000;
  localparam int T_BERS = 5000;

  longint       cyc        [NUM_CH];
  int           max_busy   [NUM_CH];
  longint       c30        [NUM_CH] [DIES_PER_CH];
  longint       c10        [NUM_CH] [DIES_PER_CH];
  longint       first_din  [NUM_CH] [DIES_PER_CH];
  longint       first_dout [NUM_CH] [DIES_PER_CH];
  longint       prog_end   [NUM_CH] [DIES_PER_CH];
  int           prog_arm   [NUM_CH] [DIES_PER_CH];
  logic   [7:0] last_cmd   [NUM_CH] [DIES_PER_CH];
  int           din_die    [NUM_CH];
  int           dout_die   [NUM_CH];
  int           din_switch [NUM_CH];
  int           dout_switch[NUM_CH];

  function new(bnf_env env);
    super.new("die_interleave", env);
  endfunction

  function void clear();
    for (int c = 0; c < NUM_CH; c++) begin
      max_busy[c] = 0;
      din_die[c] = -1;
      dout_die[c] = -1;
      din_switch[c] = 0;
      dout_switch[c] = 0;
      for (int d = 0; d < DIES_PER_CH; d++) begin
        c30[c][d] = -1;
        c10[c][d] = -1;
        first_din[c][d] = -1;
        first_dout[c][d] = -1;
        prog_end[c][d] = -1;
        prog_arm[c][d] = 0;
      end
    end
  endfunction

  task monitor(int c);
    logic [DIES_PER_CH-1:0] rb_q;
    rb_q = '1;
    forever begin
      logic [DIES_PER_CH-1:0] rb;
      logic [DIES_PER_CH-1:0] ce_n;
      logic [7:0] dq;
      int nbusy;
      int d;
      @(env.phy_vif[c].cb);
      cyc[c]++;
      rb = env.phy_vif[c].rb_n;
      ce_n = env.phy_vif[c].cb.ce_n;
      dq = env.phy_vif[c].cb.dout[7:0];
      nbusy = 0;
      for (int k = 0; k < DIES_PER_CH; k++) begin
        if (rb[k] === 1'b0) nbusy++;
        if (rb[k] === 1'b0 && rb_q[k] === 1'b1 && prog_arm[c][k] == 1) prog_arm[c][k] = 2;
        if (rb[k] === 1'b1 && rb_q[k] === 1'b0 && prog_arm[c][k] == 2) begin
          prog_end[c][k] = cyc[c];
          prog_arm[c][k] = 0;
        end
      end
      rb_q = rb;
      if (nbusy > max_busy[c]) max_busy[c] = nbusy;
      d = -1;
      for (int k = 0; k < DIES_PER_CH; k++) if (ce_n[k] === 1'b0) d = k;
      if (d < 0) continue;
      if (env.phy_vif[c].cb.cle === 1'b1) begin
        last_cmd[c][d] = dq;
        if (dq == NAND_READ1 && c30[c][d] < 0) c30[c][d] = cyc[c];
        if (dq == NAND_PROG1 && c10[c][d] < 0) begin
          c10[c][d] = cyc[c];
          prog_arm[c][d] = 1;
        end
      end
      if (env.phy_vif[c].cb.wen === 1'b1 && last_cmd[c][d] == NAND_PROG0) begin
        if (first_din[c][d] < 0) first_din[c][d] = cyc[c];
        if (din_die[c] >= 0 && din_die[c] != d) din_switch[c]++;
        din_die[c] = d;
      end
      if (env.phy_vif[c].cb.ren === 1'b1 && c30[c][d] >= 0) begin
        if (first_dout[c][d] < 0) first_dout[c][d] = cyc[c];
        if (dout_die[c] >= 0 && dout_die[c] != d) dout_switch[c]++;
        dout_die[c] = d;
      end
    end
  endtask

  function void check_programs();
    for (int c = 0; c < NUM_CH; c++) begin
      int order[$];
      for (int d = 0; d < DIES_PER_CH; d++) begin
        if (c10[c][d] < 0 || first_din[c][d] < 0 || prog_end[c][d] < 0) begin
          fail($sformatf(
               "channel %0d die %0d: program not seen on the bus (80h data %0d, 10h %0d, end %0d)",
               c,
               d,
               first_din[c][d],
               c10[c][d],
               prog_end[c][d]
               ));
          return;
        end
        order.push_back(d);
      end
      order.sort() with (c10[c][item]);
      for (int k = 1; k < order.size(); k++) begin
        int a;
        int b;
        a = order[k-1];
        b = order[k];
        if (first_din[c][b] >= prog_end[c][a])
          fail($sformatf(
               "channel %0d: die %0d data-in at %0d after die %0d's program ended at %0d",
               c,
               b,
               first_din[c][b],
               a,
               prog_end[c][a]
               ));
      end
      if (din_switch[c] != DIES_PER_CH - 1)
        fail($sformatf(
             "channel %0d: program data-in changed die %0d times, expected %0d",
             c,
             din_switch[c],
             DIES_PER_CH - 1
             ));
      if (max_busy[c] < 2) fail($sformatf("channel %0d: programs never overlapped", c));
    end
  endfunction

  function void check_reads();
    for (int c = 0; c < NUM_CH; c++) begin
      longint t_dout;
      t_dout = -1;
      for (int d = 0; d < DIES_PER_CH; d++) begin
        if (c30[c][d] < 0 || first_dout[c][d] < 0) begin
          fail($sformatf("channel %0d die %0d: read not seen on the bus", c, d));
          return;
        end
        if (t_dout < 0 || first_dout[c][d] < t_dout) t_dout = first_dout[c][d];
      end
      for (int d = 0; d < DIES_PER_CH; d++) begin
        if (c30[c][d] >= t_dout)
          fail($sformatf(
               "channel %0d: die %0d read command at %0d after the first data-out at %0d",
               c,
               d,
               c30[c][d],
               t_dout
               ));
      end
      if (max_busy[c] != DIES_PER_CH)
        fail($sformatf(
             "channel %0d: at most %0d of %0d dies busy at once during reads",
             c,
             max_busy[c],
             DIES_PER_CH
             ));
      if (dout_switch[c] != DIES_PER_CH - 1)
        fail($sformatf(
             "channel %0d: read data-out changed die %0d times, expected %0d",
             c,
             dout_switch[c],
             DIES_PER_CH - 1
             ));
    end
  endfunction

  virtual task body();
    int row;
    bnf_desc d;
    env.set_array_times(T_R, T_PROG, T_BERS);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 85);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    env.fw.cw_per_page = 4;
    init_env();
    if (failed()) return;
    foreach (cyc[c]) cyc[c] = 0;
    clear();
    for (int c = 0; c < NUM_CH; c++) begin
      automatic int cc = c;
      fork
        monitor(cc);
      join_none
    end
    row = env.make_row(90, 7);
    for (int k = 0; k < NUM_DIES; k++) begin
      d = env.new_program((k & 1) ? RING_BG : RING_HOST_WR, k, row);
      env.submit(d);
    end
    wait_all(3_000_000);
    if (failed()) return;
    check_programs();
    clear();
    for (int k = 0; k < NUM_DIES; k++) begin
      d = env.new_read((k & 1) ? RING_BG : RING_HOST_RD, k, row, 2 * (k % 2), 2);
      env.submit(d);
    end
    wait_all(2_000_000);
    if (failed()) return;
    check_reads();
    clear();
    for (int k = 0; k < NUM_DIES; k++) begin
      d = env.new_erase(RING_MAINT, k, row);
      env.submit(d);
    end
    wait_all(2_000_000);
    if (failed()) return;
    for (int c = 0; c < NUM_CH; c++) begin
      if (max_busy[c] != DIES_PER_CH)
        fail($sformatf(
             "channel %0d: at most %0d of %0d dies busy at once during erases",
             c,
             max_busy[c],
             DIES_PER_CH
             ));
    end
  endtask

endclass
