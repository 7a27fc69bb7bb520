// suspend_latency: time from a read's descriptor fetch to the suspend command on the PHY bus.
//
// A page is programmed, then a long program (and later a long erase) is started on its die;
// once the die is busy with it, a host read of the page is submitted with no other traffic and
// an AXI memory of fixed 8-cycle latency without backpressure. The latency runs from the AXI
// read beat that completes the read's descriptor to the suspend command (VENDOR_OPC, default
// 84h) on the die's PHY bus, in core cycles, printed as "MEASURE
// suspend_latency_<program|erase>_core_cycles <n> target <= 600". The requirements set the
// target at enterprise-8ch, where a figure above it fails; boot-2ch prints its figure only.
// Each read must be served while its die is suspended (its array read between the suspend
// and the resume) and complete with the right data; the program and the erase then complete
// once, with success, and the programmed page reads back correct.
class bnf_test_suspend_latency extends bnf_test_suspend_base;

  function new(bnf_env env);
    super.new("suspend_latency", env);
  endfunction

  // One case: a program (is_erase = 0) or an erase on die, then a read of row_rd.
  task one_case(bit is_erase, int die, int row_pe, int row_rd);
    bnf_desc pe;
    bnf_desc r;
    bit ok;
    realtime t0;
    realtime t_fetch;
    realtime t_susp;
    int reads0;
    int cycles;
    string what;
    what = "program";
    if (is_erase) what = "erase";
    start_pe(is_erase, die, row_pe, pe, ok);
    if (!ok) return;
    // well inside the array time, the sequencer in its busy wait
    env.wait_cycles(1000);
    reads0 = env.dies[die].n_susp_reads;
    t0 = $realtime;
    r = env.new_read(RING_HOST_RD, die, row_rd, 0, 2);
    env.submit(r);
    env.wait_cid(r.cid, 400_000, ok);
    if (!ok) begin
      fail($sformatf("read during the %s: no completion", what));
      return;
    end
    t_fetch = fetch_time(r, t0);
    t_susp  = first_susp(die, t0);
    if (t_fetch == 0) begin
      fail($sformatf("read during the %s: descriptor fetch not seen on AXI", what));
      return;
    end
    if (t_susp == 0) begin
      $display("MEASURE suspend_latency_%s_core_cycles none (no suspend command)", what);
      fail($sformatf("read during the %s: no suspend command on die %0d", what, die));
    end else begin
      cycles = int'((t_susp - t_fetch) / CLK_PERIOD_NS);
      if (NUM_DIES >= 32)
        $display("MEASURE suspend_latency_%s_core_cycles %0d target <= 600", what, cycles);
      else
        $display(
            "MEASURE suspend_latency_%s_core_cycles %0d (no target at boot-2ch)", what, cycles
        );
      if (cycles <= 0) fail($sformatf("suspend %0d cycles before the fetch of its read", cycles));
      if (cycles > 600 && NUM_DIES >= 32)
        fail($sformatf(
             "suspend latency of the %s %0d core cycles misses the target of 600", what, cycles));
      if (helds_after(die, t0) != 1)
        fail($sformatf("die %0d did not reach the suspended state once", die));
      if (env.dies[die].n_susp_reads - reads0 != 1)
        fail($sformatf(
             "the read was not served while the %s was suspended (%0d reads)",
             what,
             env.dies[die].n_susp_reads - reads0
             ));
    end
    env.wait_cid(pe.cid, 2_000_000, ok);
    if (!ok) fail($sformatf("no completion of the %s", what));
    if (resumes_after(die, t0) != (t_susp != 0 ? 1 : 0))
      fail($sformatf("%0d resumes of the %s", resumes_after(die, t0), what));
    if (pe_ends(die, t0, $realtime) != 1)
      fail($sformatf("the %s ended %0d times", what, pe_ends(die, t0, $realtime)));
  endtask

  virtual task body();
    bnf_desc p;
    int die;
    env.set_array_times(plusarg_int("T_R", 5000), 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.set_fixed_timing(8, 8);
    init_env();
    if (failed()) return;
    start_mon();
    die = (NUM_DIES > 5) ? 5 : NUM_DIES - 1;
    p   = env.new_program(RING_HOST_WR, die, env.make_row(77, 0));
    run_one(p);
    if (failed()) return;
    // long array times, so that the read surely arrives while the die is busy
    env.set_array_times(plusarg_int("T_R", 5000), 40_000, 40_000);
    env.wait_cycles(2000);
    one_case(1'b0, die, env.make_row(80, 0), env.make_row(77, 0));
    if (failed()) return;
    env.wait_cycles(2000);
    one_case(1'b1, die, env.make_row(90, 0), env.make_row(77, 0));
    if (failed()) return;
    env.set_array_times(plusarg_int("T_R", 5000), 1500, 2500);
    // the page programmed across the suspend reads back correct
    run_one(env.new_read(RING_HOST_RD, die, env.make_row(80, 0), 0, 4));
    wait_all(400_000);
  endtask

endclass
