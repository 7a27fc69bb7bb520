// read_latency: latency of a clean 4 KiB read on an idle die.
//
// A page is programmed, then its first two codewords are read with no other traffic, no read
// errors, and an AXI memory without backpressure and with a fixed latency of 8 cycles. The
// latency is measured from the last PHY data word of the read (returned on phy_din) to the
// commit of the completion entry's write in host memory, in core cycles, and printed as
// "MEASURE read_latency_core_cycles <cycles> target <= 1000". The data is checked as in every
// test, and at enterprise-8ch (where the requirements set the target) a figure above it fails
// the test.
class bnf_test_read_latency extends bnf_test_base;

  function new(bnf_env env);
    super.new("read_latency", env);
  endfunction

  virtual task body();
    bnf_desc p;
    bnf_desc r;
    bnf_cpl c;
    int die;
    int ch;
    realtime t_beat;
    realtime t_cpl;
    longint unsigned cq_addr;
    bit found;
    int cycles;
    // The target holds with the device-model tR of 5,000 PHY cycles (+T_R changes it).
    env.set_array_times(plusarg_int("T_R", 5000), 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.set_fixed_timing(8, 8);
    env.mem.record_writes = 1'b1;
    init_env();
    if (failed()) return;
    die = (NUM_DIES > 5) ? 5 : NUM_DIES - 1;
    ch  = die / DIES_PER_CH;
    p   = env.new_program(RING_HOST_WR, die, env.make_row(77, 0));
    run_one(p);
    if (failed()) return;
    env.wait_cycles(2000);
    env.mem.wr_log.delete();
    r = env.new_read(RING_HOST_RD, die, env.make_row(77, 0), 0, 2);
    run_one(r);
    if (failed()) return;
    t_beat = env.phys[ch].last_din_time;
    c = env.cpl_of[int'(r.cid)];
    cq_addr = env.fw.cq_base + 16 * c.cq_index;
    found = 1'b0;
    foreach (env.mem.wr_log[i]) begin
      if (env.mem.wr_log[i].addr <= cq_addr &&
          cq_addr < env.mem.wr_log[i].addr + env.mem.wr_log[i].nbytes) begin
        t_cpl = env.mem.wr_log[i].time_ns;
        found = 1'b1;
      end
    end
    if (!found) begin
      fail("the completion entry's write was not seen");
      return;
    end
    cycles = int'((t_cpl - t_beat) / CLK_PERIOD_NS);
    if (NUM_DIES >= 32) $display("MEASURE read_latency_core_cycles %0d target <= 1000", cycles);
    else $display("MEASURE read_latency_core_cycles %0d (no target at boot-2ch)", cycles);
    // The requirements set the target at enterprise-8ch; boot-2ch prints its figure only.
    if (cycles > 1000 && NUM_DIES >= 32)
      fail($sformatf("read latency %0d core cycles misses the target of 1,000", cycles));
    if (cycles <= 0)
      fail($sformatf("completion written %0d cycles before the last data word", cycles));
  endtask

endclass
