// onfi_cmds: every ONFI command of the subset through the rings, watching ready/busy and polling.
//
// On every die, first with ready/busy watched (CH_CTRL.poll_mode 0), then with status polling
// (poll_mode 1, a non-default poll interval): reset (FFh), read ID at 00h and 20h (90h), read
// status (70h), set features and get features (EFh, EEh), page program (80h-10h), page read
// (00h-30h) and block erase (60h-D0h). A monitor per channel records the command bytes each die
// receives. Expected (Channel sequencer, "Segments and the micro-program table" and "Busy wait,
// polling and time-outs"): each die receives every one of these command bytes; read status
// enhanced (78h with the row) appears only in poll mode, on every die; the reference model
// predicts every completion (status, ID, status and feature bytes, page and sector data).
class bnf_test_onfi_cmds extends bnf_test_base;

  int seen[NUM_CH][DIES_PER_CH][int];  // command byte -> count

  function new(bnf_env env);
    super.new("onfi_cmds", env);
  endfunction

  task monitor(int c);
    forever begin
      logic [DIES_PER_CH-1:0] ce_n;
      @(env.phy_vif[c].cb);
      ce_n = env.phy_vif[c].cb.ce_n;
      if (env.phy_vif[c].cb.cle === 1'b1) begin
        for (int d = 0; d < DIES_PER_CH; d++) begin
          if (ce_n[d] === 1'b0) seen[c][d][int'(env.phy_vif[c].cb.dout[7:0])]++;
        end
      end
    end
  endtask

  function void clear();
    for (int c = 0; c < NUM_CH; c++) for (int d = 0; d < DIES_PER_CH; d++) seen[c][d].delete();
  endfunction

  task per_die(logic [7:0] opc, logic [7:0] faddr);
    for (int k = 0; k < NUM_DIES; k++) begin
      bnf_desc d;
      d = env.new_desc(opc, RING_MAINT, k);
      d.faddr = faddr;
      if (opc == DOP_SET_FEAT) d.fdata = {8'(k), 8'h5A, 8'(faddr), 8'(k * 3 + 1)};
      env.submit(d);
    end
    wait_all(1_000_000);
  endtask

  task round(int n, int block);
    int resets[NUM_DIES];
    bnf_desc d;
    foreach (resets[k]) resets[k] = env.dies[k].n_resets;
    per_die(DOP_RESET, 8'h00);
    per_die(DOP_READ_ID, 8'h00);
    per_die(DOP_READ_ID, 8'h20);
    per_die(DOP_READ_STATUS, 8'h00);
    per_die(DOP_SET_FEAT, 8'(8'h10 + n));
    per_die(DOP_GET_FEAT, 8'(8'h10 + n));
    if (failed()) return;
    for (int k = 0; k < NUM_DIES; k++) begin
      d = env.new_program((k & 1) ? RING_BG : RING_HOST_WR, k, env.make_row(block, n));
      env.submit(d);
    end
    wait_all(2_000_000);
    for (int k = 0; k < NUM_DIES; k++) begin
      d = env.new_read((k & 1) ? RING_BG : RING_HOST_RD, k, env.make_row(block, n), k % 3, 2);
      env.submit(d);
    end
    wait_all(2_000_000);
    for (int k = 0; k < NUM_DIES; k++) begin
      d = env.new_erase(RING_MAINT, k, env.make_row(block, 0));
      env.submit(d);
    end
    wait_all(2_000_000);
    if (failed()) return;
    foreach (resets[k]) begin
      if (env.dies[k].n_resets != resets[k] + 1)
        fail($sformatf(
             "die %0d: %0d resets in round %0d, expected 1", k, env.dies[k].n_resets - resets[k], n
             ));
    end
  endtask

  function void check_seen(int n, bit poll);
    byte unsigned need[$];
    need = '{
        NAND_RESET,
        NAND_READ_ID,
        NAND_STATUS,
        NAND_SET_FEAT,
        NAND_GET_FEAT,
        NAND_PROG0,
        NAND_PROG1,
        NAND_READ0,
        NAND_READ1,
        NAND_ERASE0,
        NAND_ERASE1
    };
    for (int c = 0; c < NUM_CH; c++) begin
      for (int d = 0; d < DIES_PER_CH; d++) begin
        foreach (need[i]) begin
          if (!seen[c][d].exists(int'(need[i])))
            fail($sformatf("round %0d: channel %0d die %0d never received %02hh", n, c, d, need[i]
                 ));
        end
        if (poll && !seen[c][d].exists(int'(NAND_STATUS_ENH)))
          fail($sformatf("poll mode: channel %0d die %0d never polled with 78h", c, d));
        if (!poll && seen[c][d].exists(int'(NAND_STATUS_ENH)))
          fail($sformatf(
               "ready/busy mode: channel %0d die %0d received 78h %0d times",
               c,
               d,
               seen[c][d][int'(NAND_STATUS_ENH)]
               ));
      end
    end
  endfunction

  virtual task body();
    env.set_array_times(500, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    env.fw.cw_per_page = 4;
    init_env();
    if (failed()) return;
    for (int c = 0; c < NUM_CH; c++) begin
      automatic int cc = c;
      fork
        monitor(cc);
      join_none
    end
    clear();
    round(0, 120);
    if (failed()) return;
    check_seen(0, 1'b0);
    // Status polling with a non-default interval
    for (int c = 0; c < NUM_CH; c++) begin
      env.fw.poll_mode[c] = 1'b1;
      env.fw.poll_interval_reg[c] = 48 + 8 * c;
      env.fw.wr(env.fw.ch_reg(c, CH_CTRL), {env.fw.poll_interval_reg[c][15:0], 15'd0, 1'b1});
    end
    clear();
    round(1, 122);
    if (failed()) return;
    check_seen(1, 1'b1);
  endtask

endclass
