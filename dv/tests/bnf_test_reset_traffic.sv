// reset_traffic: the block is reset under traffic, re-initialized, and runs traffic again.
//
// Programs and reads run on every channel when rst_n and every phy_rst_n are asserted together.
// The commands in flight are lost (no completion may appear for them afterwards); the pages
// and blocks they were writing become unknown. After the reset every register reads its reset
// value again; the firmware sets the block up again, resets every die through the maintenance
// ring, and a second round of programs and reads, including reads of pages programmed before
// the reset, must complete with their data checked.
class bnf_test_reset_traffic extends bnf_test_base;

  int used_page[longint];  // die << 20 | row, pages that were ever the target of a program

  function new(bnf_env env);
    super.new("reset_traffic", env);
  endfunction

  function int fresh_row(int die);
    forever begin
      int row;
      longint k;
      row = env.make_row(env.rng.range(64, 1000), env.rng.range(0, 255));
      k   = (longint'(die) << 20) | row;
      if (!used_page.exists(k)) begin
        used_page[k] = 1;
        return row;
      end
    end
  endfunction

  task traffic(int n, ref int rows_done[$], ref int dies_done[$], input bit wait_end);
    bnf_desc d;
    for (int i = 0; i < n; i++) begin
      int die;
      die = env.rng.range(0, NUM_DIES - 1);
      if (rows_done.size() != 0 && env.rng.chance(50)) begin
        int j;
        j = env.rng.range(0, rows_done.size() - 1);
        d = env.new_read(RING_HOST_RD, dies_done[j], rows_done[j], 0, 2);
      end else begin
        d = env.new_program(RING_HOST_WR, die, fresh_row(die));
      end
      env.submit(d);
    end
    if (wait_end) wait_all(4_000_000);
  endtask

  virtual task body();
    int rows_done[$];
    int dies_done[$];
    bnf_tlm_pred dropped[$];
    string bad[$];
    int ndrop;
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = 80;
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    // Four codewords per page (PAGE_CFG) keep the run short; +CW_PER_PAGE changes it.
    env.fw.cw_per_page = plusarg_int("CW_PER_PAGE", 4);
    init_env();
    if (failed()) return;
    // Round 0: programs that complete before the reset.
    traffic(NUM_CH * 2, rows_done, dies_done, 1'b1);
    if (failed()) return;
    foreach (env.sb.done_q[i]) begin
      if (env.sb.done_q[i].d.opc == DOP_PROGRAM && env.sb.done_q[i].status == ST_OK) begin
        rows_done.push_back(int'(env.sb.done_q[i].d.row));
        dies_done.push_back(env.sb.done_q[i].d.die);
      end
    end
    // Round 1: traffic cut by a reset.
    traffic(NUM_CH * 3, rows_done, dies_done, 1'b0);
    env.wait_cycles(env.rng.range(3000, 12000));
    env.reset(60);
    env.sb.drop_pending(dropped);
    ndrop = dropped.size();
    foreach (dropped[i]) begin
      if (dropped[i].d.opc == DOP_PROGRAM)
        env.model.mark_unknown(dropped[i].d.die, int'(dropped[i].d.row));
    end
    env.fw.forget_state();
    env.model.forget_die_state();
    bnf_report::info(1, name, $sformatf("reset with %0d commands in flight", ndrop));
    if (ndrop == 0) fail("no command was in flight at the reset");
    // Registers are back at their reset values.
    env.fw.check_defaults(bad);
    foreach (bad[i]) bnf_report::info(0, name, bad[i]);
    if (bad.size() != 0)
      fail($sformatf("after the reset: %0d registers differ, first: %s", bad.size(), bad[0]));
    if (failed()) return;
    // Re-initialization: set-up, and a reset of every die (their operations were cut).
    init_env();
    if (failed()) return;
    for (int d = 0; d < NUM_DIES; d++) begin
      bnf_desc r;
      r = env.new_desc(DOP_RESET, RING_MAINT, d);
      env.submit(r);
    end
    wait_all(1_000_000);
    if (failed()) return;
    // Round 2: traffic again, reads of pages programmed before the reset included.
    traffic(NUM_CH * 3, rows_done, dies_done, 1'b1);
  endtask

endclass
