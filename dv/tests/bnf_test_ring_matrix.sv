// ring_matrix: every descriptor opcode on every submission ring, and status polls of a busy die
// and of a die with a cache-read chain open.
//
// The queue manager validates a descriptor without regard to its ring (Queue manager page, "Tag
// allocation and decode"; Interfaces page, "Descriptor": no rule names the ring), so each opcode is
// accepted on each ring and an unknown opcode completes with INVALID on each. First, on every ring
// r, with the reference model predicting every completion: a page program (die r), a read of the
// page another ring programmed, the erase of a third ring's block, then reset, read ID, read
// status, set features and get features of the same address (die r), and unknown opcodes (00h, 0Ah,
// 7Fh, FFh); each valid command must complete with OK and each unknown one with INVALID. Then, with
// status polling on (CH_CTRL.poll_mode 1; Channel sequencer page, "Busy wait, polling and
// time-outs": a 78h poll every poll interval while the die is busy): a program and an erase on die
// 0, then a sequential cache-read chain on die 0 behind a blocker read (Channel sequencer, "Cache
// reads": the busy wait after a 31h is polled the same way). A monitor of channel 0 records the die
// model's state at each 78h that die 0 receives; the test fails unless 78h came while an array
// operation ran and while the chain was open, and unless the chain opened.
class bnf_test_ring_matrix extends bnf_test_mp_base;

  localparam int NRING = 4;
  localparam int CHAIN = 4;

  bnf_desc valid_q[$];
  bnf_desc bad_q  [$];
  int      polls  [4];  // 78h bytes received by die 0, by its state (bnf_cov CD_*)

  function new(bnf_env env);
    super.new("ring_matrix", env);
  endfunction

  function int die_of(int r);
    return r % NUM_DIES;
  endfunction

  // The row of the page that ring r programs (plane 0, one block per ring).
  function int row_of(int r);
    return env.make_row(40 + 2 * r, 3);
  endfunction

  task submit_valid(bnf_desc d);
    env.submit(d);
    valid_q.push_back(d);
  endtask

  // One maintenance command of kind opc on every ring, then wait for all of them.
  task maint_round(logic [7:0] opc, logic [7:0] faddr);
    bnf_desc d;
    for (int r = 0; r < NRING; r++) begin
      d = env.new_desc(opc, r, die_of(r));
      d.faddr = faddr;
      if (opc == DOP_SET_FEAT) d.fdata = {8'(r), 8'h69, 8'h96, 8'(r * 5 + 1)};
      submit_valid(d);
    end
    wait_all(1_000_000);
  endtask

  task part_rings();
    bnf_desc d;
    logic [7:0] unk[4];
    // Programs, one per ring
    for (int r = 0; r < NRING; r++) submit_valid(env.new_program(r, die_of(r), row_of(r)));
    wait_all(2_000_000);
    if (failed()) return;
    // Reads: ring r reads the page of ring r + 1
    for (int r = 0; r < NRING; r++) begin
      int q;
      q = (r + 1) % NRING;
      submit_valid(env.new_read(r, die_of(q), row_of(q), 0, env.fw.cw_per_page));
    end
    wait_all(2_000_000);
    if (failed()) return;
    // Erases: ring r erases the block of ring r + 2
    for (int r = 0; r < NRING; r++) begin
      int q;
      q = (r + 2) % NRING;
      submit_valid(env.new_erase(r, die_of(q), row_of(q)));
    end
    wait_all(2_000_000);
    if (failed()) return;
    maint_round(DOP_RESET, 8'h00);
    maint_round(DOP_READ_ID, 8'h00);
    maint_round(DOP_READ_STATUS, 8'h00);
    maint_round(DOP_SET_FEAT, 8'h10);
    maint_round(DOP_GET_FEAT, 8'h10);
    if (failed()) return;
    // Unknown opcodes, one per ring, and 00h on the host-write ring too
    unk = '{8'h00, 8'h0A, 8'h7F, 8'hFF};
    for (int r = 0; r < NRING; r++) begin
      d = env.new_desc(unk[r], r, die_of(r));
      env.submit(d);
      bad_q.push_back(d);
    end
    d = env.new_desc(8'h00, RING_HOST_WR, die_of(RING_HOST_WR));
    env.submit(d);
    bad_q.push_back(d);
    wait_all(1_000_000);
  endtask

  // Records die 0's state (the die model's own classification) at each 78h it receives.
  task poll_monitor();
    forever begin
      @(env.phy_vif[0].cb);
      if (env.phy_vif[0].cb.cle === 1'b1 && env.phy_vif[0].cb.ce_n[0] === 1'b0 &&
          env.phy_vif[0].cb.dout[7:0] === NAND_STATUS_ENH)
        polls[env.dies[0].cmd_die_state()]++;
    end
  endtask

  task part_poll();
    int rows[$];
    int blk_row;
    int c0;
    for (int c = 0; c < NUM_CH; c++) begin
      env.fw.poll_mode[c] = 1'b1;
      env.fw.wr(env.fw.ch_reg(c, CH_CTRL), {env.fw.poll_interval_reg[c][15:0], 15'd0, 1'b1});
    end
    fork
      poll_monitor();
    join_none
    // A program and an erase on die 0: polled while the array runs
    submit_valid(env.new_program(RING_HOST_WR, 0, env.make_row(60, 7)));
    wait_all(2_000_000);
    submit_valid(env.new_erase(RING_MAINT, 0, env.make_row(62, 0)));
    wait_all(2_000_000);
    if (failed()) return;
    // A sequential cache-read chain on die 0 (plane 0) behind a blocker read
    blk_row = env.make_row(30, 0);
    preload(0, blk_row);
    for (int i = 0; i < CHAIN; i++) rows.push_back(env.make_row(90, 10 + i));
    foreach (rows[i]) preload(0, rows[i]);
    c0 = env.dies[0].n_cache_first;
    submit_valid(env.new_read(RING_HOST_RD, 0, blk_row, 0, 2));
    foreach (rows[i]) begin
      bnf_desc d;
      d = env.new_read(RING_HOST_RD, 0, rows[i], 0, 2);
      submit_valid(d);
    end
    wait_all(2_000_000);
    if (failed()) return;
    if (env.dies[0].n_cache_first == c0) fail("poll mode: no cache-read chain opened on die 0");
    if (polls[bnf_cov::CD_BUSY] == 0)
      fail("poll mode: die 0 received no 78h while an array operation ran");
    if (polls[bnf_cov::CD_CHAIN] == 0)
      fail("poll mode: die 0 received no 78h while a cache-read chain was open");
    $display("MEASURE %s 78h polls of die 0: %0d suspended, %0d chain open, %0d busy, %0d idle",
             name, polls[bnf_cov::CD_SUSPENDED], polls[bnf_cov::CD_CHAIN], polls[bnf_cov::CD_BUSY],
             polls[bnf_cov::CD_IDLE]);
  endtask

  // A valid command completed with OK and an unknown opcode with INVALID, on every ring (the
  // scoreboard has matched each completion against the model's prediction as well).
  function void check_status();
    foreach (valid_q[i]) begin
      bnf_desc d;
      d = valid_q[i];
      if (!env.cpl_of.exists(int'(d.cid))) fail($sformatf("no completion for %s", d.sprint()));
      else if (env.cpl_of[int'(d.cid)].status() != ST_OK)
        fail($sformatf(
             "%s completed with status %02h, expected OK",
             d.sprint(),
             env.cpl_of[int'(d.cid)].status()
             ));
    end
    foreach (bad_q[i]) begin
      bnf_desc d;
      d = bad_q[i];
      if (!env.cpl_of.exists(int'(d.cid))) fail($sformatf("no completion for %s", d.sprint()));
      else if (env.cpl_of[int'(d.cid)].status() != ST_INVALID)
        fail($sformatf(
             "%s completed with status %02h, expected INVALID",
             d.sprint(),
             env.cpl_of[int'(d.cid)].status()
             ));
    end
  endfunction

  virtual task body();
    int n;
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    init_env();
    if (failed()) return;
    part_rings();
    if (failed()) return;
    part_poll();
    if (failed()) return;
    check_status();
    n = valid_q.size() + bad_q.size();
    if (env.sb.n_cpl != n) fail($sformatf("%0d completions, expected %0d", env.sb.n_cpl, n));
    $display("MEASURE %s: %0d commands accepted with OK, %0d unknown opcodes refused", name,
             valid_q.size(), bad_q.size());
  endtask

endclass
