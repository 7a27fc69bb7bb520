// irq_coal_lower: a CMPL_COAL setting written after entries or time were counted is judged at
// once against them.
//
// Definitions (Registers page, section Interrupts and errors): irq_cmpl sets when coal_count
// completion entries have been written since it was last cleared, or when coal_timeout units
// of 16 cycles have passed since the first entry counted after the clear; an entry counts on the
// OKAY response of its phase-carrying write. A count or a time-out is a property of the entries
// and the time since the clear, not of the cycle in which the setting was written, so:
// - count: with coal_count 16 and the timer off, five host reads complete (five entries, below
//   the count); CMPL_COAL is then written with coal_count 3, and in a second round 5: irq_cmpl
//   must rise 1 to LAT_MAX cycles after that write's access phase, with no further entry. A
//   setting of 6 must not raise it; the sixth entry then does, 1 to LAT_MAX cycles after its
//   response.
// - time-out: with coal_count 0 and coal_timeout 200 (3,200 cycles), one entry is written and
//   about 1,000 cycles later coal_timeout is lowered to 20 (320 cycles, already passed):
//   irq_cmpl must rise within one 16-cycle unit plus LAT_MAX of the write. A time-out raised
//   from 40 to 80 before the first expiry raises it at the new expiry: 16 * 80 to
//   16 * 80 + LAT_MAX cycles after the entry's response, and not at 16 * 40.
// Every rise is printed as a MEASURE line; the reads' data is checked by the scoreboard.
class bnf_test_irq_coal_lower extends bnf_test_base;

  localparam int LAT_MAX = 4;
  localparam int TM_UNIT = 16;
  localparam int WAIT_NONE = 2000;

  realtime cmpl_rise[$];
  int      row;

  function new(bnf_env env);
    super.new("irq_coal_lower", env);
  endfunction

  task monitor();
    bit c_q;
    c_q = 1'b0;
    forever begin
      bit c;
      @(env.ctl_vif.cb);
      c = env.ctl_vif.cb.irq_cmpl === 1'b1;
      if (c && !c_q) cmpl_rise.push_back($realtime);
      c_q = c;
    end
  endtask

  function int cyc(realtime a, realtime b);
    return int'((b - a) / CLK_PERIOD_NS);
  endfunction

  function realtime first_after(realtime t);
    foreach (cmpl_rise[i]) if (cmpl_rise[i] > t) return cmpl_rise[i];
    return -1.0;
  endfunction

  function void measure(string what, int got, int lo, int hi);
    bnf_report::info(0, name, $sformatf(
                     "MEASURE irq_coal_lower %s: %0d cycles (bound %0d to %0d)", what, got, lo, hi
                     ));
    if (got < lo || got > hi)
      fail($sformatf("%s: %0d cycles, outside [%0d, %0d]", what, got, lo, hi));
  endfunction

  task set_coal(int count, int timeout, output realtime t_wr);
    env.fw.coal_count   = count;
    env.fw.coal_timeout = timeout;
    env.fw.wr(R_CMPL_COAL, {timeout[15:0], 8'd0, count[7:0]});
    t_wr = env.apb.last_end_ns;
  endtask

  // W1C of IRQ_STATUS[0]; the interrupt must be low afterwards.
  task clear_cmpl(string what);
    logic [31:0] v;
    env.fw.wr(R_IRQ_STATUS, 32'h1);
    env.wait_cycles(LAT_MAX + 2);
    env.fw.rd(R_IRQ_STATUS, v);
    if (v[0] !== 1'b0 || env.ctl_vif.irq_cmpl !== 1'b0)
      fail($sformatf(
           "%s: IRQ_STATUS %08h, irq_cmpl %0b after the clear", what, v, env.ctl_vif.irq_cmpl));
  endtask

  // n host reads of one codeword of the test's page, run to their completions; t returns the
  // sorted response times of their phase-carrying entry writes.
  task reads(int n, ref realtime t[$]);
    bnf_desc cmds[$];
    t.delete();
    for (int i = 0; i < n; i++) begin
      bnf_desc d;
      d = env.new_read(RING_HOST_RD, 0, row, i % 2, 1);
      env.submit(d);
      cmds.push_back(d);
    end
    foreach (cmds[i]) begin
      bit ok;
      env.wait_cid(cmds[i].cid, 400_000, ok);
      if (!ok) begin
        fail($sformatf("no completion for %s", cmds[i].sprint()));
        return;
      end
    end
    foreach (cmds[k]) begin
      bnf_cpl c;
      logic [1:0] rsp;
      realtime tb;
      realtime t0;
      c  = env.cpl_of[int'(cmds[k].cid)];
      t0 = $realtime - CLK_PERIOD_NS * real'(env.ctl_vif.cycle - cmds[k].submit_cycle);
      tb = env.mem.b_time_at(env.fw.cq_base + 16 * c.cq_index, t0, rsp);
      for (int w = 0; w < 1000 && tb < 0; w++) begin
        env.wait_cycles(1);
        tb = env.mem.b_time_at(env.fw.cq_base + 16 * c.cq_index, t0, rsp);
      end
      if (tb < 0 || rsp != AXI_RESP_OKAY) begin
        fail($sformatf("no OKAY write response recorded for the entry of %s", cmds[k].sprint()));
        return;
      end
      t.push_back(tb);
    end
    t.sort();
    env.wait_cycles(LAT_MAX + 2);
  endtask

  // Count: five entries counted under coal_count 16, then coal_count lowered to low.
  task count_lowered(int low);
    realtime t[$];
    realtime t_clr;
    realtime t_wr;
    realtime r;
    set_coal(16, 0, t_wr);
    clear_cmpl($sformatf("count %0d set-up", low));
    t_clr = $realtime;
    reads(5, t);
    if (failed()) return;
    if (first_after(t_clr) >= 0) begin
      fail("irq_cmpl rose on 5 entries with coal_count 16");
      return;
    end
    set_coal(low, 0, t_wr);
    env.wait_cycles(WAIT_NONE);
    r = first_after(t_clr);
    if (r < 0) begin
      fail($sformatf(
           "irq_cmpl did not rise within %0d cycles of CMPL_COAL lowering coal_count to %0d %s",
           WAIT_NONE,
           low,
           "with 5 entries already counted"
           ));
      return;
    end
    measure($sformatf("coal_count 16 -> %0d after 5 entries: CMPL_COAL write to irq_cmpl", low),
            cyc(t_wr, r), 1, LAT_MAX);
  endtask

  // Count: a setting above the entries counted does not raise it; the entry that reaches it
  // does.
  task count_above();
    realtime t[$];
    realtime t_clr;
    realtime t_wr;
    realtime r;
    set_coal(16, 0, t_wr);
    clear_cmpl("count 6 set-up");
    t_clr = $realtime;
    reads(5, t);
    if (failed()) return;
    set_coal(6, 0, t_wr);
    env.wait_cycles(WAIT_NONE);
    if (first_after(t_clr) >= 0) begin
      fail("irq_cmpl rose when coal_count was set to 6 with 5 entries counted");
      return;
    end
    reads(1, t);
    if (failed()) return;
    r = first_after(t_clr);
    if (r < 0) begin
      fail("irq_cmpl did not rise on the 6th entry with coal_count 6");
      return;
    end
    measure("coal_count 6: 6th entry response to irq_cmpl", cyc(t[0], r), 1, LAT_MAX);
  endtask

  // Time-out lowered below the time already counted.
  task timeout_lowered();
    realtime t[$];
    realtime t_clr;
    realtime t_wr;
    realtime r;
    set_coal(0, 200, t_wr);
    clear_cmpl("time-out 200 set-up");
    t_clr = $realtime;
    reads(1, t);
    if (failed()) return;
    env.wait_cycles(1000 - cyc(t[0], $realtime));
    if (first_after(t_clr) >= 0) begin
      fail("irq_cmpl rose about 1,000 cycles after the entry with coal_timeout 200");
      return;
    end
    set_coal(0, 20, t_wr);
    env.wait_cycles(WAIT_NONE);
    r = first_after(t_clr);
    if (r < 0) begin
      fail($sformatf(
           "irq_cmpl did not rise within %0d cycles of coal_timeout lowered to 20 %s",
           WAIT_NONE,
           "(320 cycles) about 1,000 cycles after the first entry"
           ));
      return;
    end
    measure("coal_timeout 200 -> 20 after 1,000 cycles: CMPL_COAL write to irq_cmpl", cyc(t_wr, r),
            1, TM_UNIT + LAT_MAX);
  endtask

  // Time-out raised before its expiry: the new expiry counts from the same first entry.
  task timeout_raised();
    realtime t[$];
    realtime t_clr;
    realtime t_wr;
    realtime r;
    set_coal(0, 40, t_wr);
    clear_cmpl("time-out 40 set-up");
    t_clr = $realtime;
    reads(1, t);
    if (failed()) return;
    if (cyc(t[0], $realtime) >= 16 * 40 - 100) begin
      fail("the time-out 40 case took too long to set up");
      return;
    end
    set_coal(0, 80, t_wr);
    env.wait_cycles(16 * 80 + 4 * LAT_MAX - cyc(t[0], $realtime));
    r = first_after(t_clr);
    if (r < 0) begin
      fail("irq_cmpl did not rise after coal_timeout was raised from 40 to 80");
      return;
    end
    measure("coal_timeout 40 -> 80 before expiry: first entry response to irq_cmpl", cyc(t[0], r),
            16 * 80, 16 * 80 + LAT_MAX);
  endtask

  virtual task body();
    bnf_desc p;
    env.set_array_times(300, 1000, 1200);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 85);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    env.mem.wr_lat_min = 4;
    env.mem.wr_lat_max = 30;
    env.mem.record_b = 1'b1;
    env.fw.cw_per_page = 2;
    init_env();
    if (failed()) return;
    fork
      monitor();
    join_none
    row = env.make_row(21, 3);
    p   = env.new_program(RING_HOST_WR, 0, row);
    run_one(p);
    if (failed()) return;
    count_lowered(3);
    if (failed()) return;
    count_lowered(5);
    if (failed()) return;
    count_above();
    if (failed()) return;
    timeout_lowered();
    if (failed()) return;
    timeout_raised();
    if (failed()) return;
    clear_cmpl("end");
  endtask

endclass
