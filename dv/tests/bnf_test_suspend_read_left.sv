// suspend_read_left: no suspend for a read that has left; a later read still gets the
// operation's one suspend in time.
//
// Requirements: "suspends a program or erase when a read arrives, at most one suspend per
// operation"; "A read to a programming or erasing die: suspend on the bus within 600 core
// cycles of fetch, when no other transfer holds the channel". Die scheduler, "Suspend and
// resume" (S1, S2, S5, S10); Channel sequencer, "Suspend and resume" (the withdrawn suspend);
// Registers, DIE_SUSP. Suspend on, chaining off, host memory answering in one or two cycles
// without backpressure, array time T_PE PHY cycles, pages of CW_PER_PAGE codewords. On one die:
// a program or erase; a host read A of another block, fetched before the operation's busy wait
// and aborted (ABORT) ABORT_DELAY core cycles after its fetch; a host read B of a third block
// B_DELAY core cycles after the operation's busy-making confirm (10h, D0h). Expected: A
// completes ABORTED and never reaches the die; no suspend command (VENDOR_OPC, 84h) on the die
// before B's fetch (the suspend decided for A is withdrawn); the operation's one suspend within
// 600 core cycles of the AXI read beat that completes B's descriptor (counted as
// suspend_latency counts, printed as "MEASURE suspend_read_left_<case>_core_cycles <n> target
// <= 600"); B served while suspended; one resume; the operation ended once, after it; DIE_SUSP
// of the die one more held suspend and no more found finished (a withdrawn suspend is not
// counted). Statuses and data are checked by the scoreboard against the reference model; the
// programmed pages read back correct.
// Parts (+PART): 0 a program, A fetched during its data-in (after its 80h) and aborted before
// the 10h; 1 the same with a multi-plane program (pairing on) and the pair's data-in; 2 an
// erase with tWB at its register maximum, A fetched after D0h and its abort done before tWB has
// run out. Each part fails when A did not meet the operation there (it cannot pass without the
// case).
class bnf_test_suspend_read_left extends bnf_test_suspend_base;

  localparam logic [15:0] R_DIE_SUSP = 16'h0B00;  // + 4 * die
  localparam int T_PE = (NUM_CH >= 8) ? 6000 : 12_000;  // PHY cycles
  localparam int CW_PER_PAGE = (NUM_CH >= 8) ? 4 : 2;
  localparam int ABORT_DELAY = 20;  // core cycles from A's fetch to the ABORT write
  localparam int B_DELAY = 2000;  // core cycles from the busy-making confirm to B's submission
  localparam int T_WB_MAX = 255;  // CH_TIMING0 t_wb, PHY cycles
  localparam int SUSP_TARGET = 600;

  // Cases
  localparam int OP_PROG = 0;
  localparam int OP_MP_PROG = 1;
  localparam int OP_ERASE = 2;

  int die;
  int ch;
  int row_a;
  int row_b;

  function new(bnf_env env);
    super.new("suspend_read_left", env);
  endfunction

  function bnf_tlm_pred find_pred(bnf_desc d);
    foreach (env.sb.pend[i]) if (env.sb.pend[i].d == d) return env.sb.pend[i];
    return null;
  endfunction

  // Polls every core cycle until the die takes program data-in (an 80h and its address cycles
  // are on the bus); the time, or 0 after max_cycles.
  task wait_prog_data(int max_cycles, output realtime t);
    t = 0;
    for (int n = 0; n < max_cycles; n++) begin
      if (env.dies[die].seq == bnf_nand_die::SQ_PROG_DATA) begin
        t = $realtime;
        return;
      end
      @(env.ctl_vif.cb);
    end
  endtask

  // Polls every core cycle until an array operation of kind on row starts on die d at or
  // after t0 (its confirm on the bus, the die model's start record); its time, or 0.
  task wait_start(int d, bnf_die_state_e kind, int row, realtime t0, int max_cycles,
                  output realtime t);
    int k;
    t = 0;
    for (int n = 0; n < max_cycles; n++) begin
      k = env.dies[d].op_start_idx(kind, row, t0);
      if (k >= 0) begin
        t = env.dies[d].op_start_t[k];
        return;
      end
      @(env.ctl_vif.cb);
    end
  endtask

  // Polls every core cycle until d's descriptor has been fetched (submitted at t0); 0 when not.
  task wait_fetch(bnf_desc d, realtime t0, int max_cycles, output realtime t);
    t = 0;
    for (int n = 0; n < max_cycles && t == 0; n++) begin
      @(env.ctl_vif.cb);
      t = fetch_time(d, t0);
    end
  endtask

  task wait_until(realtime t);
    while ($realtime < t) @(env.ctl_vif.cb);
  endtask

  function int cyc(realtime dt);
    return int'(dt / CLK_PERIOD_NS);
  endfunction

  // CH_TIMING0 of the die's channel with t_wb set to v.
  task set_t_wb(int v);
    env.fw.t_wb[ch] = v;
    env.fw.wr(env.fw.ch_reg(ch, CH_TIMING0), {
              env.fw.t_ccs[ch][7:0], env.fw.t_adl[ch][7:0], env.fw.t_whr[ch][7:0], v[7:0]});
  endtask

  // SCHED_CTRL with pairing on or off.
  task set_pairing(bit on);
    env.fw.mp_en = on;
    env.fw.wr(R_SCHED_CTRL, {
              env.fw.pair_hold[15:0], 13'd0, env.fw.susp_en, env.fw.cache_en, env.fw.mp_en});
  endtask

  // Read A of a case: submitted on the trigger of op (80h of the program's data-in, the
  // erase's D0h), aborted ABORT_DELAY core cycles after its fetch; returns the time the abort
  // request ended, or 0 on a failure.
  task read_a(int op, string what, int row_pe, realtime t0, output realtime t_ab);
    bnf_desc a;
    bnf_tlm_pred pa;
    realtime t_trig;
    realtime t_sub;
    realtime tfa;
    bit found;
    bit ok;
    t_ab = 0;
    tfa  = 0;
    case (op)
      OP_ERASE: wait_start(die, DS_ERASE, row_pe, t0, 400_000, t_trig);
      default:  wait_prog_data(400_000, t_trig);
    endcase
    if (t_trig == 0) begin
      fail($sformatf("%s: the operation never reached the die", what));
      return;
    end
    a = env.new_read(RING_HOST_RD, die, row_a, 0, 2);
    env.submit(a);
    t_sub = $realtime;
    wait_fetch(a, t_sub, 20_000, tfa);
    if (tfa == 0) begin
      fail($sformatf("%s: read A not fetched", what));
      return;
    end
    env.wait_cycles(ABORT_DELAY);
    pa = find_pred(a);
    if (pa == null) begin
      fail($sformatf("%s: read A completed before its abort", what));
      return;
    end
    bnf_tlm_abort::expect_aborted(env.model, pa, 1'b0);
    env.fw.abort_cmd(a.cid, found);
    t_ab = $realtime;
    if (!found) begin
      fail($sformatf("%s: the abort of read A did not find it", what));
      t_ab = 0;
      return;
    end
    // queued at a busy die
    env.cov.cg_abort.sample(bnf_tlm_abort::STG_QUEUED, 8'h0A);
    env.wait_cid(a.cid, 20_000, ok);
    if (!ok) begin
      fail($sformatf("%s: read A did not complete on its abort", what));
      return;
    end
    if (env.cpl_of[int'(a.cid)].status() != ST_ABORTED)
      fail($sformatf(
           "%s: read A completed with status %02h, expected ABORTED",
           what,
           env.cpl_of[int'(a.cid)].status()
           ));
    // Where A met the operation: before the program's 10h; before the erase's tWB had run
    // out (the busy wait starts after tWB).
    case (op)
      OP_ERASE: begin
        int c_fa;
        int c_ab;
        int c_wb;
        c_fa = cyc(tfa - t_trig);
        c_ab = cyc(t_ab - t_trig);
        c_wb = cyc(PHY_PERIOD_NS * T_WB_MAX);
        if (tfa < t_trig || c_ab >= c_wb)
          fail($sformatf(
               "%s: read A fetched %0d and its abort ended %0d core cycles after D0h, %s (%0d)",
               what,
               c_fa,
               c_ab,
               "not both before tWB had run out",
               c_wb
               ));
      end
      default: begin
        if (tfa < t_trig || env.dies[die].op_start_idx(DS_PROGRAM, row_pe, t0) >= 0)
          fail($sformatf(
               "%s: read A not fetched and aborted between the program's 80h and its 10h", what));
      end
    endcase
    bnf_report::info(1, name, $sformatf(
                     "%s: trigger at %0.1f us, read A submitted %0d core cycles later, %s %0.1f us",
                     what,
                     t_trig / 1000.0,
                     int'((t_sub - t_trig) / CLK_PERIOD_NS),
                     "its abort ended at",
                     t_ab / 1000.0
                     ));
    if (env.dies[die].op_start_idx(DS_READ, row_a, t0) >= 0)
      fail($sformatf("%s: the aborted read A reached the die", what));
  endtask

  // One case of op on row_pe (and, for the multi-plane program, its plane partner row_pe2).
  task one_case(int op, string what, int row_pe, int row_pe2);
    bnf_desc pe[$];
    bnf_desc b;
    bnf_die_state_e kind;
    realtime t0;
    realtime t_ab;
    realtime t_conf;
    realtime tfb;
    realtime t_susp;
    logic [31:0] v;
    logic [31:0] v0;
    int reads0;
    int rd_idx0;
    int n_mp;
    int n_susp;
    int n_held;
    int n_res;
    int cycles;
    logic [7:0] st_b;
    bit seen_b;
    kind = (op == OP_ERASE) ? DS_ERASE : DS_PROGRAM;
    t0 = $realtime;
    reads0 = int'(env.dies[die].n_susp_reads);
    rd_idx0 = env.dies[die].susp_rd_row.size();
    n_mp = int'(env.dies[die].n_mp_prog);
    env.fw.rd(R_DIE_SUSP + 16'(4 * die), v0);
    if (op == OP_ERASE) begin
      pe.push_back(env.new_erase(RING_MAINT, die, row_pe));
    end else begin
      pe.push_back(env.new_program(RING_HOST_WR, die, row_pe));
      if (op == OP_MP_PROG) pe.push_back(env.new_program(RING_HOST_WR, die, row_pe2));
    end
    foreach (pe[i]) env.submit(pe[i]);
    read_a(op, what, row_pe, t0, t_ab);
    if (failed()) return;
    // B, B_DELAY core cycles after the busy-making confirm
    wait_start(die, kind, row_pe, t0, 400_000, t_conf);
    if (t_conf == 0) begin
      fail($sformatf("%s: the operation's confirm never came", what));
      return;
    end
    wait_until(t_conf + CLK_PERIOD_NS * B_DELAY);
    if (pe_ends(die, t0, $realtime) != 0) begin
      fail($sformatf("%s: the operation ended before read B (set-up broken)", what));
      return;
    end
    b = env.new_read(RING_HOST_RD, die, row_b, 0, 2);
    env.submit(b);
    wait_fetch(b, t_conf, 20_000, tfb);
    if (tfb == 0) begin
      fail($sformatf("%s: read B not fetched", what));
      return;
    end
    wait_all(2_000_000);
    if (failed()) return;
    // No suspend before B's fetch: the one decided for A is withdrawn, or never decided.
    if (susp_cmds(die, t0, tfb) != 0)
      fail($sformatf(
           {
             "%s: %0d suspend command(s) on die %0d before read B's fetch at %0.1f us ",
             "(read A aborted by %0.1f us, the confirm at %0.1f us);%s"
           },
           what,
           susp_cmds(
               die, t0, tfb
           ),
           die,
           tfb / 1000.0,
           t_ab / 1000.0,
           t_conf / 1000.0,
           die_story(
               die, t0, $realtime
           )
           ));
    t_susp = first_susp(die, tfb);
    if (t_susp == 0) begin
      $display("MEASURE suspend_read_left_%s_core_cycles none (no suspend command) target <= %0d",
               what, SUSP_TARGET);
      fail($sformatf(
           "%s: no suspend command on die %0d after read B's fetch;%s",
           what,
           die,
           die_story(
               die, t0, $realtime
           )
           ));
    end else begin
      cycles = cyc(t_susp - tfb);
      $display("MEASURE suspend_read_left_%s_core_cycles %0d target <= %0d", what, cycles,
               SUSP_TARGET);
      if (cycles > SUSP_TARGET)
        fail($sformatf(
             "%s: suspend %0d core cycles after read B's fetch misses the target of %0d;%s",
             what,
             cycles,
             SUSP_TARGET,
             die_story(
                 die, t0, $realtime
             )
             ));
    end
    n_susp = susp_cmds(die, t0, $realtime);
    n_held = helds_after(die, t0);
    n_res  = resumes_after(die, t0);
    if (n_susp != 1 || n_held != 1 || n_res != 1)
      fail($sformatf(
           "%s: %0d suspend commands, %0d suspended states, %0d resumes, expected one each",
           what,
           n_susp,
           n_held,
           n_res
           ));
    seen_b = 1'b0;
    for (int i = rd_idx0; i < env.dies[die].susp_rd_row.size(); i++)
      if (env.dies[die].susp_rd_row[i] == row_b) seen_b = 1'b1;
    if (!seen_b || int'(env.dies[die].n_susp_reads) - reads0 != 1)
      fail($sformatf(
           "%s: %0d array reads while suspended, read B %0sserved among them",
           what,
           int'(env.dies[die].n_susp_reads) - reads0,
           seen_b ? "" : "not "
           ));
    if (env.dies[die].op_start_idx(DS_READ, row_a, t0) >= 0)
      fail($sformatf("%s: the aborted read A reached the die", what));
    if (pe_ends(die, t0, $realtime) != 1)
      fail($sformatf("%s: the operation ended %0d times", what, pe_ends(die, t0, $realtime)));
    if (pe_end_before_resume(die, t0))
      fail($sformatf("%s: the operation ended before its resume", what));
    if (op == OP_MP_PROG && int'(env.dies[die].n_mp_prog) != n_mp + 1)
      fail($sformatf(
           "%s: %0d multi-plane programs on the die, expected the pair as one",
           what,
           int'(env.dies[die].n_mp_prog) - n_mp
           ));
    foreach (pe[i])
      if (env.cpl_of[int'(pe[i].cid)].status() != ST_OK)
        fail($sformatf(
             "%s: %s completed with status %02h",
             what,
             pe[i].sprint(),
             env.cpl_of[int'(pe[i].cid)].status()
             ));
    st_b = env.cpl_of[int'(b.cid)].status();
    if (st_b != ST_OK) fail($sformatf("%s: read B completed with status %02h", what, st_b));
    // DIE_SUSP (the Registers page): one more suspend that held the operation, none more that
    // found it finished; a withdrawn suspend is not counted.
    env.fw.rd(R_DIE_SUSP + 16'(4 * die), v);
    if (v[15:0] - v0[15:0] != 16'd1 || v[31:16] != v0[31:16])
      fail($sformatf(
           "%s: DIE_SUSP[%0d] reads %08h, %08h before the case: %0d held, %0d found finished%s",
           what,
           die,
           v,
           v0,
           v[15:0] - v0[15:0],
           v[31:16] - v0[31:16],
           ", expected one held and none found finished"
           ));
    if (failed()) begin
      string st;
      st = die_story(die, t0, $realtime);
      bnf_report::info(0, name, $sformatf("%s: die %0d:%s", what, die, st));
      return;
    end
    // the pages programmed across the suspend read back correct; the erased page is gone
    env.set_array_times(500, 1500, 2000);
    if (op == OP_ERASE) begin
      if (env.dies[die].is_programmed(row_pe + 3))
        fail($sformatf("%s: page %05h of the erased block still holds data", what, row_pe + 3));
    end else begin
      foreach (pe[i]) begin
        run_one(env.new_read(RING_HOST_RD, die, int'(pe[i].row), 0, CW_PER_PAGE));
      end
    end
    env.set_array_times(500, T_PE, T_PE);
  endtask

  virtual task body();
    env.set_array_times(500, 1500, 2000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = CW_PER_PAGE;
    env.fw.cache_en = 1'b0;
    env.fw.susp_en = 1'b1;
    // pairing only in part 1 (a lone program would wait for a plane partner)
    env.fw.mp_en = 1'b0;
    env.mem.set_fixed_timing(1, 2);
    init_env();
    if (failed()) return;
    start_mon();
    die = (NUM_DIES > 4) ? 4 : NUM_DIES - 1;
    ch = die / DIES_PER_CH;
    row_a = env.make_row(30, 0);
    row_b = env.make_row(40, 0);
    // the pages of A and B, and one in the block that part 2 erases
    run_one(env.new_program(RING_HOST_WR, die, row_a));
    run_one(env.new_program(RING_HOST_WR, die, row_b));
    if (in_part(2)) run_one(env.new_program(RING_HOST_WR, die, env.make_row(60, 3)));
    if (failed()) return;
    env.set_array_times(500, T_PE, T_PE);
    if (in_part(0)) begin
      one_case(OP_PROG, "program", env.make_row(20, 0), 0);
      if (failed()) return;
    end
    if (in_part(1)) begin
      set_pairing(1'b1);
      one_case(OP_MP_PROG, "mp_program", env.make_row(50, 0), env.make_row(51, 0));
      if (failed()) return;
      set_pairing(1'b0);
    end
    if (in_part(2)) begin
      set_t_wb(T_WB_MAX);
      one_case(OP_ERASE, "erase", env.make_row(60, 0), 0);
      if (failed()) return;
      set_t_wb(20);
    end
  endtask

endclass
