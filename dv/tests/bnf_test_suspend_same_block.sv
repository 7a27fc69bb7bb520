// suspend_same_block: a read of the block being programmed or erased does not keep another
// read from suspending the operation.
//
// Requirements: "A read to a programming or erasing die: suspend on the bus within 600 core
// cycles of fetch, when no other transfer holds the channel"; Die scheduler, rules 1 and 2 (a
// read of the busy block waits for the operation on the die), S1 (an eligible read asks for a
// suspend). Suspend on, pairing and chaining off, host memory latency 1 to 2 cycles without
// backpressure. Two cases on one die, each with an array time of t_long() PHY cycles, as parts
// (+PART):
//   0: a program of page 2 of block 7; while it runs, a host read of page 1 of block 7, then,
//      once that read has been taken in, a host read of page 0 of block 8;
//   1: the same with an erase of block 7 (the block-7 read then reads an erased page).
// Expected: the suspend command (VENDOR_OPC, 84h) on the die's bus within 600 core cycles of
// the AXI read beat that completes the block-8 read's descriptor (counted as suspend_latency
// counts); the block-8 read served while the operation is suspended (its array read between
// the suspend and the resume); the block-7 read's array read only after the operation's end
// (same-block order); the operation ended once. Data and status of every command are checked
// by the scoreboard against the reference model. Printed as "MEASURE
// suspend_same_block_<program|erase>_core_cycles <n> target <= 600".
class bnf_test_suspend_same_block extends bnf_test_sched_base;

  function new(bnf_env env);
    super.new("suspend_same_block", env);
  endfunction

  // Array time of the long program or erase, PHY cycles: long enough for both reads to be
  // fetched and for the block-8 read to be served while it is suspended.
  function int t_long();
    return (NUM_DIES >= 32) ? 3000 : 6000;
  endfunction

  task one_case(bit is_erase, int die);
    bnf_desc pe;
    bnf_desc r7;
    bnf_desc r8;
    realtime t0;
    realtime tf7;
    realtime tf8;
    realtime t_susp;
    realtime t_end;
    int rd_idx0;
    int k7;
    int cycles;
    bit ok;
    bit seen8;
    string what;
    what = is_erase ? "erase" : "program";
    t0 = $realtime;
    rd_idx0 = env.dies[die].susp_rd_row.size();
    start_pe(is_erase, die, env.make_row(7, 2), pe, ok);
    if (!ok) return;
    env.wait_cycles(200);
    r7 = env.new_read(RING_HOST_RD, die, env.make_row(7, 1), 0, 2);
    submit_taken(r7, tf7);
    if (failed()) return;
    r8 = env.new_read(RING_HOST_RD, die, env.make_row(8, 0), 0, 2);
    submit_taken(r8, tf8);
    if (failed()) return;
    if (env.completed.exists(int'(pe.cid))) begin
      fail($sformatf("the %s ended before both reads were taken in (set-up broken)", what));
      return;
    end
    wait_all(1_000_000);
    if (failed()) return;
    t_susp = first_susp(die, t0);
    if (t_susp == 0) begin
      $display("MEASURE suspend_same_block_%s_core_cycles none (no suspend command)", what);
      fail($sformatf(
           "%s of block 7 with a read of block 7 queued: no suspend command on die %0d %s;%s",
           what,
           die,
           "for the read of block 8",
           die_story(
               die, t0, $realtime
           )
           ));
      return;
    end
    cycles = int'((t_susp - tf8) / CLK_PERIOD_NS);
    $display("MEASURE suspend_same_block_%s_core_cycles %0d target <= 600", what, cycles);
    if (cycles <= 0 || cycles > 600)
      fail($sformatf(
           "%s: suspend %0d core cycles after the fetch of the block-8 read (target 1 to 600);%s",
           what,
           cycles,
           die_story(
               die, t0, $realtime
           )
           ));
    if (susp_cmds(die, t0, $realtime) != 1 || helds_after(die, t0) != 1)
      fail($sformatf(
           "%s: %0d suspend commands, %0d suspended states, expected one each",
           what,
           susp_cmds(
               die, t0, $realtime
           ),
           helds_after(
               die, t0
           )
           ));
    seen8 = 1'b0;
    for (int i = rd_idx0; i < env.dies[die].susp_rd_row.size(); i++) begin
      if (env.dies[die].susp_rd_row[i] == int'(r8.row)) seen8 = 1'b1;
      if (env.dies[die].susp_rd_row[i] == int'(r7.row))
        fail($sformatf(
             "%s: the read of block 7 was served while its block's %s was suspended", what, what));
    end
    if (!seen8) fail($sformatf("%s: the read of block 8 was not served while suspended", what));
    if (pe_ends(die, t0, $realtime) != 1) begin
      fail($sformatf("%s: the operation ended %0d times", what, pe_ends(die, t0, $realtime)));
      return;
    end
    t_end = 0;
    foreach (env.dies[die].pe_end_t[i])
      if (env.dies[die].pe_end_t[i] > t0) t_end = env.dies[die].pe_end_t[i];
    k7 = start_idx(r7, t0);
    if (k7 < 0 || env.dies[die].op_start_t[k7] < t_end)
      fail($sformatf(
           "%s: the read of block 7 started before its block's %s ended;%s",
           what,
           what,
           start_story(
               die, t0
           )
           ));
  endtask

  virtual task body();
    int die;
    env.set_array_times(500, 1500, 2000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 2;
    // The erased page of part 1 fails every decode: short decoder runs and one retry step keep
    // its ladder short (the reference model is given the same settings).
    env.fw.bf_max_iter = 4;
    env.fw.ms_max_iter = 4;
    env.fw.retry_steps = 1;
    env.fw.mp_en = 1'b0;
    env.fw.cache_en = 1'b0;
    env.fw.susp_en = 1'b1;
    env.mem.set_fixed_timing(1, 2);
    init_env();
    if (failed()) return;
    start_mon();
    die = 0;
    preload(die, env.make_row(7, 1));
    preload(die, env.make_row(8, 0));
    env.set_array_times(500, t_long(), t_long());
    if (in_part(0)) begin
      one_case(1'b0, die);
      if (failed()) return;
      env.wait_cycles(1000);
    end
    if (in_part(1)) one_case(1'b1, die);
  endtask

endclass
