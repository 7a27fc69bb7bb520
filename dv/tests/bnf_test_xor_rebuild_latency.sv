// xor_rebuild_latency: the rebuild target of the requirements (Cross-die XOR parity, "Latency
// and throughput").
//
// A rebuild of one 4 KiB read (two codewords) from a stripe of 8 members on 8 idle dies
// completes within 2 x (tR + one page of data-out) + 2,000 core cycles. The stripe: eight data
// pages on dies 0 .. 7 in channel-first order and their parity page on die 8 (one die per
// channel and a second on channel 0, whose first die is the one rebuilt), full pages of
// PAGE_CFG codewords (8, the firmware's default), the device-model tR of 5,000 PHY cycles, no
// read errors, an AXI memory without backpressure and with a fixed latency of 8 cycles. The
// page of die 0 is rebuilt from the list of the other eight pages (an even length: the K0
// correction applies), with every die idle. The figure runs from the rebuild's doorbell write
// (so it includes the descriptor fetch, which the target's "of its fetch" leaves out) to the
// commit of its completion entry in host memory, in core cycles.
//
// The bound is computed from the testbench's settings: tR is the die model's array read time
// (t_r, PHY cycles); "one page of data-out" is read as the requirement words it, the whole
// page: PAGE_CFG codewords of the member's code on the bus at 16 bits per PHY clock, PAGE_CFG x
// CW_BYTES / 2 PHY cycles (the test plan's entry reads it the same way); PHY cycles become core
// cycles by the testbench's clock periods (PHY_PERIOD_NS / CLK_PERIOD_NS). The test prints both
// terms and the bound as MEASURE lines:
//   MEASURE xor_rebuild_latency_tr_phy_cycles <tR>
//   MEASURE xor_rebuild_latency_page_dout_phy_cycles <page data-out> (<n> codewords of <b> B)
//   MEASURE xor_rebuild_latency_core_cycles <cycles> target <= <bound> (...)
// and fails above the bound at enterprise-8ch. For information it also prints the figure
// against the tighter bound in which the data-out term is only the two codewords the member
// reads transfer (MEASURE xor_rebuild_latency_read_dout_bound_core_cycles; not a target, it
// fails nothing). At boot-2ch (four dies: a list of three) it prints its figures with no
// target. The rebuilt sectors are checked by the scoreboard. +T_R=<n> changes tR;
// +XOR_REBUILD=0 stops after the stripe (its pages checked on the dies).
class bnf_test_xor_rebuild_latency extends bnf_test_xor_base;

  localparam int T_R = 5000;

  function new(bnf_env env);
    super.new("xor_rebuild_latency", env);
  endfunction

  virtual task body();
    int nd;
    int dies[$];
    bnf_desc mem[$];
    bnf_desc par;
    bnf_desc ps[$];
    bnf_desc r;
    bnf_tlm_pred p;
    bnf_cpl c;
    longint unsigned la;
    longint unsigned cq_addr;
    realtime t0;
    realtime t_cpl;
    bit found;
    int cycles;
    int limit;
    int dout_phy;
    int rd_dout_phy;
    int limit_rd;
    bit target;
    env.set_array_times(plusarg_int("T_R", T_R), 2500, 3000);
    env.err.mode = ERR_ZERO;
    env.mem.set_fixed_timing(8, 8);
    target = NUM_DIES >= 9;
    nd = target ? 9 : NUM_DIES;
    xor_init();
    if (failed()) return;
    stripe_dies(0, nd, dies);
    submit_stripe(dies[0:nd-2], dies[nd-1], env.make_row(110, 0), 0, mem, par);
    settle(4_000_000, "stripe programmed");
    if (failed()) return;
    if (!rebuild_on) return;
    if (target && ps_count(mem, par) != 8)
      fail($sformatf("a list of %0d pages, the target's stripe has 8 members", ps_count(mem, par)));
    others(mem, par, mem[0], ps);
    la = write_list(ps);
    env.wait_cycles(2000);
    foreach (dies[i])
      if (!env.dies[dies[i]].idle())
        fail($sformatf("die %0d not idle before the rebuild", dies[i]));
    env.mem.record_writes = 1'b1;
    env.mem.wr_log.delete();
    r = new_rebuild(mem[0].die, int'(mem[0].row), 0, 2, la, ps.size());
    env.submit(r);
    t0 = $realtime;
    p  = find_pred(r);
    if (p != null) check_rebuild_model(p, mem[0], mem);
    run_wait(r);
    if (failed()) return;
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
    env.mem.record_writes = 1'b0;
    if (!found) begin
      fail("the rebuild's completion entry write was not seen");
      return;
    end
    cycles = int'((t_cpl - t0) / CLK_PERIOD_NS);
    // the terms of the bound, from the die model's tR, the page size and the clock periods
    dout_phy = env.fw.cw_per_page * env.model.cw_bytes[0] / 2;
    rd_dout_phy = r.cw_count * env.model.cw_bytes[0] / 2;
    limit = int'(2.0 * real'(env.dies[dies[1]].t_r + dout_phy) * PHY_PERIOD_NS / CLK_PERIOD_NS)
        + 2000;
    limit_rd = int'(2.0 * real'(env.dies[dies[1]].t_r + rd_dout_phy) * PHY_PERIOD_NS /
                    CLK_PERIOD_NS) + 2000;
    $display("MEASURE xor_rebuild_latency_tr_phy_cycles %0d", env.dies[dies[1]].t_r);
    $display("MEASURE xor_rebuild_latency_page_dout_phy_cycles %0d (%0d codewords of %0d B)",
             dout_phy, env.fw.cw_per_page, env.model.cw_bytes[0]);
    if (target)
      $display(
          "MEASURE xor_rebuild_latency_core_cycles %0d target <= %0d (%s, %0d members, %s)",
          cycles,
          limit,
          env.cfg_name,
          ps.size(),
          $sformatf(
              "2 x (%0d + %0d) PHY cycles x %0.1f + 2000",
              env.dies[dies[1]].t_r,
              dout_phy,
              PHY_PERIOD_NS / CLK_PERIOD_NS
          )
      );
    else
      $display(
          "MEASURE xor_rebuild_latency_core_cycles %0d (%s, %0d members; no target; bound %0d)",
          cycles,
          env.cfg_name,
          ps.size(),
          limit
      );
    $display("MEASURE xor_rebuild_latency_read_dout_bound_core_cycles %0d bound %0d (%s; %s)",
             cycles, limit_rd, $sformatf("data-out term %0d PHY cycles of %0d codewords",
                                         rd_dout_phy, r.cw_count),
             "information only, not a target");
    if (target && cycles > limit)
      fail($sformatf("rebuild latency %0d core cycles misses the target of %0d", cycles, limit));
    if (cycles <= 0) fail($sformatf("rebuild completed %0d cycles after its submission", cycles));
  endtask

  // The length of the rebuild's list: the stripe's pages but the rebuilt one.
  function int ps_count(bnf_desc mem[$], bnf_desc par);
    return mem.size() + ((par != null) ? 1 : 0) - 1;
  endfunction

  // Waits for the completion of d.
  task run_wait(bnf_desc d);
    bit ok;
    env.wait_cid(d.cid, 2_000_000, ok);
    if (!ok) fail($sformatf("no completion for %s", d.sprint()));
  endtask

endclass
