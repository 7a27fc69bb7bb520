// timing_regs: the channel timing registers with non-default values, checked on the PHY bus.
//
// Each channel gets its own tWB, tWHR, tADL, tRHW, tRR, tRST (and tFEAT, tCCS, suspend wait)
// values drawn from the seed, some below and some above the reset values, and odd channels poll
// status. Every command of the subset runs on every die. bnf_phy_protocol_chk checks each rule
// against the programmed values (Registers, channel timing registers). The test's own
// monitor measures, per channel, the shortest gap after each rule's start event and checks it
// too: at least the programmed value plus one cycle for every rule, tRST included (FFh to the
// die's next cycle), and for tWHR and tADL, whose waits sit between two micro-ops of one segment,
// at most SLACK cycles more, so the bus uses the programmed value and not another one.
class bnf_test_timing_regs extends bnf_test_base;

  localparam int SLACK = 16;
  localparam longint NONE = 64'h7FFF_FFFF_FFFF_FFFF;

  longint cyc    [NUM_CH];
  longint min_wb [NUM_CH];
  longint min_whr[NUM_CH];
  longint min_adl[NUM_CH];
  longint min_rhw[NUM_CH];
  longint min_rr [NUM_CH];
  longint min_rst[NUM_CH];

  function new(bnf_env env);
    super.new("timing_regs", env);
  endfunction

  function void take_min(ref longint m, input longint v);
    if (v < m) m = v;
  endfunction

  task monitor(int c);
    longint busy_at[DIES_PER_CH];
    longint whr_at[DIES_PER_CH];
    longint adl_at[DIES_PER_CH];
    longint rr_at[DIES_PER_CH];
    longint rst_at[DIES_PER_CH];
    logic [7:0] last_cmd[DIES_PER_CH];
    int n_addr[DIES_PER_CH];
    bit n_din0[DIES_PER_CH];
    longint rhw_at;
    logic [DIES_PER_CH-1:0] rb_q;
    for (int d = 0; d < DIES_PER_CH; d++) begin
      busy_at[d] = -1;
      whr_at[d] = -1;
      adl_at[d] = -1;
      rr_at[d] = -1;
      rst_at[d] = -1;
      last_cmd[d] = 8'h00;
      n_addr[d] = 0;
      n_din0[d] = 1'b0;
    end
    rhw_at = -1;
    rb_q   = '1;
    forever begin
      logic cle, ale, wen, ren;
      logic [7:0] dq;
      logic [DIES_PER_CH-1:0] ce_n;
      logic [DIES_PER_CH-1:0] rb;
      int d;
      @(env.phy_vif[c].cb);
      cyc[c]++;
      cle  = env.phy_vif[c].cb.cle === 1'b1;
      ale  = env.phy_vif[c].cb.ale === 1'b1;
      wen  = env.phy_vif[c].cb.wen === 1'b1;
      ren  = env.phy_vif[c].cb.ren === 1'b1;
      dq   = env.phy_vif[c].cb.dout[7:0];
      ce_n = env.phy_vif[c].cb.ce_n;
      rb   = env.phy_vif[c].rb_n;
      for (int k = 0; k < DIES_PER_CH; k++)
      if (rb[k] === 1'b1 && rb_q[k] === 1'b0) rr_at[k] = cyc[c];
      rb_q = rb;
      d = -1;
      for (int k = 0; k < DIES_PER_CH; k++) if (ce_n[k] === 1'b0) d = k;
      if (d < 0 || !(cle || ale || wen || ren)) continue;
      if (busy_at[d] >= 0) begin
        take_min(min_wb[c], cyc[c] - busy_at[d]);
        busy_at[d] = -1;
      end
      if (rst_at[d] >= 0) begin
        take_min(min_rst[c], cyc[c] - rst_at[d]);
        rst_at[d] = -1;
      end
      if (!ren && rhw_at >= 0) begin
        take_min(min_rhw[c], cyc[c] - rhw_at);
        rhw_at = -1;
      end
      if (cle) begin
        last_cmd[d] = dq;
        n_addr[d]   = 0;
        n_din0[d]   = 1'b1;
        whr_at[d]   = -1;
        adl_at[d]   = -1;
        if (dq inside {NAND_READ1, NAND_PROG1, NAND_ERASE1}) busy_at[d] = cyc[c];
        if (dq == NAND_RESET) rst_at[d] = cyc[c];
        if (dq == NAND_STATUS) whr_at[d] = cyc[c];
      end
      if (ale) begin
        n_addr[d]++;
        if (last_cmd[d] == NAND_STATUS_ENH && n_addr[d] == 3) whr_at[d] = cyc[c];
        if (last_cmd[d] == NAND_READ_ID && n_addr[d] == 1) whr_at[d] = cyc[c];
        if (last_cmd[d] == NAND_PROG0 && n_addr[d] == 5) adl_at[d] = cyc[c];
        if (last_cmd[d] == NAND_SET_FEAT && n_addr[d] == 1) adl_at[d] = cyc[c];
      end
      if (wen) begin
        if (n_din0[d] && adl_at[d] >= 0) take_min(min_adl[c], cyc[c] - adl_at[d]);
        n_din0[d] = 1'b0;
        adl_at[d] = -1;
      end
      if (ren) begin
        if (whr_at[d] >= 0) begin
          take_min(min_whr[c], cyc[c] - whr_at[d]);
          whr_at[d] = -1;
        end
        if (rr_at[d] >= 0) begin
          if (!(last_cmd[d] inside {NAND_STATUS, NAND_STATUS_ENH, NAND_READ_ID}))
            take_min(min_rr[c], cyc[c] - rr_at[d]);
          rr_at[d] = -1;
        end
        rhw_at = cyc[c];
      end
    end
  endtask

  function void draw();
    for (int c = 0; c < NUM_CH; c++) begin
      bit lo;
      lo = (c % 2) == 0;
      env.fw.t_wb[c] = lo ? env.rng.range(6, 18) : env.rng.range(30, 90);
      env.fw.t_whr[c] = lo ? env.rng.range(6, 20) : env.rng.range(30, 100);
      env.fw.t_adl[c] = lo ? env.rng.range(10, 50) : env.rng.range(70, 200);
      env.fw.t_ccs[c] = env.rng.range(10, 200);
      env.fw.t_rhw[c] = lo ? env.rng.range(6, 30) : env.rng.range(50, 150);
      env.fw.t_rr[c] = lo ? env.rng.range(2, 7) : env.rng.range(10, 60);
      env.fw.t_feat[c] = env.rng.range(100, 500);
      env.fw.t_rst[c] = lo ? env.rng.range(200, 900) : env.rng.range(1100, 2500);
      env.fw.t_susp[c] = env.rng.range(100, 800);
      env.fw.poll_mode[c] = (c % 4) >= 2 || (NUM_CH == 2 && c == 1);
      env.fw.poll_interval_reg[c] = env.rng.range(32, 128);
      min_wb[c] = NONE;
      min_whr[c] = NONE;
      min_adl[c] = NONE;
      min_rhw[c] = NONE;
      min_rr[c] = NONE;
      min_rst[c] = NONE;
      cyc[c] = 0;
    end
  endfunction

  function void check_min(int c, string what, longint m, int v, bit upper);
    if (m == NONE) begin
      fail($sformatf("channel %0d: no %s event seen", c, what));
      return;
    end
    if (m < v + 1)
      fail($sformatf("channel %0d: %s gap of %0d cycles, register %0d", c, what, m, v));
    if (upper && m > v + 1 + SLACK)
      fail($sformatf(
           "channel %0d: shortest %s gap %0d cycles, register %0d: not the programmed wait",
           c,
           what,
           m,
           v
           ));
  endfunction

  task all_dies(logic [7:0] opc, logic [7:0] faddr);
    for (int k = 0; k < NUM_DIES; k++) begin
      bnf_desc d;
      d = env.new_desc(opc, RING_MAINT, k);
      d.faddr = faddr;
      d.fdata = {8'(k), 8'h77, 8'h12, 8'(k + 9)};
      env.submit(d);
    end
    wait_all(1_000_000);
  endtask

  virtual task body();
    bnf_desc d;
    int row;
    env.set_array_times(500, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    draw();
    env.fw.cw_per_page = 4;
    init_env();
    if (failed()) return;
    for (int c = 0; c < NUM_CH; c++) begin
      automatic int cc = c;
      bnf_report::info(1, name, $sformatf(
                       "channel %0d: tWB %0d tWHR %0d tADL %0d tRHW %0d tRR %0d tRST %0d poll %0b",
                       c,
                       env.fw.t_wb[c],
                       env.fw.t_whr[c],
                       env.fw.t_adl[c],
                       env.fw.t_rhw[c],
                       env.fw.t_rr[c],
                       env.fw.t_rst[c],
                       env.fw.poll_mode[c]
                       ));
      fork
        monitor(cc);
      join_none
    end
    row = env.make_row(140, 1);
    all_dies(DOP_RESET, 8'h00);
    all_dies(DOP_READ_ID, 8'h00);
    all_dies(DOP_READ_STATUS, 8'h00);
    all_dies(DOP_SET_FEAT, 8'h21);
    all_dies(DOP_GET_FEAT, 8'h21);
    if (failed()) return;
    for (int k = 0; k < NUM_DIES; k++) begin
      d = env.new_program(RING_HOST_WR, k, row);
      env.submit(d);
    end
    wait_all(2_000_000);
    for (int k = 0; k < NUM_DIES; k++) begin
      d = env.new_read(RING_HOST_RD, k, row, k % 2, 3);
      env.submit(d);
    end
    wait_all(2_000_000);
    for (int k = 0; k < NUM_DIES; k++) begin
      d = env.new_erase(RING_MAINT, k, row);
      env.submit(d);
    end
    wait_all(2_000_000);
    all_dies(DOP_READ_STATUS, 8'h00);
    if (failed()) return;
    for (int c = 0; c < NUM_CH; c++) begin
      bnf_report::info(1, name, $sformatf(
                       {
                         "channel %0d shortest gaps: tWB %0d tWHR %0d tADL %0d tRHW %0d tRR %0d ",
                         "tRST %0d"
                       },
                       c,
                       min_wb[c],
                       min_whr[c],
                       min_adl[c],
                       min_rhw[c],
                       min_rr[c],
                       min_rst[c]
                       ));
      check_min(c, "tWB", min_wb[c], env.fw.t_wb[c], 1'b0);
      check_min(c, "tWHR", min_whr[c], env.fw.t_whr[c], 1'b1);
      check_min(c, "tADL", min_adl[c], env.fw.t_adl[c], 1'b1);
      check_min(c, "tRHW", min_rhw[c], env.fw.t_rhw[c], 1'b0);
      // In poll mode the data-out follows a poll's status byte, not ready/busy.
      if (!env.fw.poll_mode[c]) check_min(c, "tRR", min_rr[c], env.fw.t_rr[c], 1'b0);
      check_min(c, "tRST", min_rst[c], env.fw.t_rst[c], 1'b0);
    end
  endtask

endclass
