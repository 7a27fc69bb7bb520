// irq_coalesce: the completion interrupt's count and time-out coalescing, its clear, and the
// error interrupt's rise, write-one-to-clear and mask, measured in core cycles.
//
// Definitions (Registers page, section Interrupts and errors; Register file page, section
// Interrupts): irq_cmpl is IRQ_STATUS[0]; it sets when coal_count entries have been written
// since the last clear (an entry counts on the OKAY response of its phase-carrying write), or
// coal_timeout periods of 16 cycles after the first entry counted since the clear; while it is
// set nothing is counted and the timer stops, and the clear restarts both; 0 turns a trigger
// off. irq_err is registered from ERR_STATUS & ~ERR_MASK. The AXI memory model records the time
// of every write response; the test's monitor records every edge of both interrupts.
// Bounds: the count trigger rises 1 to LAT_MAX cycles after the response of the entry that
// reaches the count and never before it; the time-out trigger rises 16 * coal_timeout to
// 16 * coal_timeout + LAT_MAX cycles after the response of the first entry not yet signalled,
// whatever entries follow; a clear, a mask or an unmask moves the interrupt 1 to LAT_MAX cycles
// after the register write's access phase. LAT_MAX allows the registered event pulse of the
// queue manager and the interrupt register. Each measurement prints a MEASURE line.
class bnf_test_irq_coalesce extends bnf_test_base;

  localparam int LAT_MAX = 4;

  realtime cmpl_rise[$];
  realtime cmpl_fall[$];
  realtime err_rise [$];
  realtime err_fall [$];
  int      n_meas;

  function new(bnf_env env);
    super.new("irq_coalesce", env);
  endfunction

  task monitor();
    bit c_q;
    bit e_q;
    c_q = 1'b0;
    e_q = 1'b0;
    forever begin
      bit c;
      bit e;
      @(env.ctl_vif.cb);
      c = env.ctl_vif.cb.irq_cmpl === 1'b1;
      e = env.ctl_vif.cb.irq_err === 1'b1;
      if (c && !c_q) cmpl_rise.push_back($realtime);
      if (!c && c_q) cmpl_fall.push_back($realtime);
      if (e && !e_q) err_rise.push_back($realtime);
      if (!e && e_q) err_fall.push_back($realtime);
      c_q = c;
      e_q = e;
    end
  endtask

  function int cyc(realtime a, realtime b);
    return int'((b - a) / CLK_PERIOD_NS);
  endfunction

  // First edge recorded in q after time t, or -1.
  function realtime first_after(const ref realtime q[$], input realtime t);
    foreach (q[i]) if (q[i] > t) return q[i];
    return -1.0;
  endfunction

  function int count_in(const ref realtime q[$], input realtime t0, input realtime t1);
    int n;
    n = 0;
    foreach (q[i]) if (q[i] > t0 && q[i] <= t1) n++;
    return n;
  endfunction

  // Checks a measured latency against [lo, hi] and prints it.
  function void measure(string what, int got, int lo, int hi);
    n_meas++;
    bnf_report::info(0, name, $sformatf(
                     "MEASURE irq_coalesce %s: %0d cycles (bound %0d to %0d)", what, got, lo, hi));
    if (got < lo || got > hi)
      fail($sformatf("%s: %0d cycles, outside [%0d, %0d]", what, got, lo, hi));
  endfunction

  // The response time of the phase-carrying write of each completion of cmds, sorted, found
  // from the completion entries the firmware read (it may see an entry before its write
  // response: this waits for the responses, then LAT_MAX + 2 cycles more).
  task resp_times(const ref bnf_desc cmds[$], ref realtime t[$]);
    t.delete();
    foreach (cmds[k]) begin
      bnf_cpl c;
      logic [1:0] rsp;
      realtime tb;
      realtime t0;
      if (!env.cpl_of.exists(int'(cmds[k].cid))) begin
        fail($sformatf("no completion for %s", cmds[k].sprint()));
        return;
      end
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

  task set_coal(int count, int timeout);
    env.fw.coal_count   = count;
    env.fw.coal_timeout = timeout;
    env.fw.wr(R_CMPL_COAL, {timeout[15:0], 8'd0, count[7:0]});
  endtask

  // W1C of IRQ_STATUS[0] with the fall measured (when the interrupt was high).
  task clear_cmpl(string what);
    realtime t;
    realtime f;
    logic [31:0] v;
    bit was;
    was = env.ctl_vif.irq_cmpl === 1'b1;
    env.fw.wr(R_IRQ_STATUS, 32'h1);
    t = env.apb.last_end_ns;
    env.wait_cycles(LAT_MAX + 2);
    env.fw.rd(R_IRQ_STATUS, v);
    if (v[0] !== 1'b0) fail($sformatf("%s: IRQ_STATUS %08h after the clear", what, v));
    if (was) begin
      f = first_after(cmpl_fall, t - CLK_PERIOD_NS);
      if (f < 0) fail($sformatf("%s: irq_cmpl did not fall after the clear", what));
      else measure({what, ": clear to irq_cmpl low"}, cyc(t, f), 1, LAT_MAX);
    end
  endtask

  task submit_n(int n, ref bnf_desc cmds[$]);
    for (int i = 0; i < n; i++) begin
      bnf_desc d;
      d = env.new_desc(DOP_READ_STATUS, RING_MAINT, i % NUM_DIES);
      env.submit(d);
      cmds.push_back(d);
    end
  endtask

  task wait_cmds(const ref bnf_desc cmds[$]);
    foreach (cmds[i]) begin
      bit ok;
      env.wait_cid(cmds[i].cid, 400_000, ok);
      if (!ok) fail($sformatf("no completion for %s", cmds[i].sprint()));
    end
  endtask

  // Count coalescing: the interrupt rises on the entry that reaches coal_count; entries while
  // it is set are not counted; the clear restarts the count.
  task count_part(int n);
    bnf_desc cmds[$];
    bnf_desc more[$];
    realtime t[$];
    realtime r;
    realtime t_clr;
    set_coal(n, 0);
    clear_cmpl("count set-up");
    t_clr = $realtime;
    submit_n(n, cmds);
    wait_cmds(cmds);
    env.wait_cycles(LAT_MAX + 2);
    if (failed()) return;
    resp_times(cmds, t);
    if (failed()) return;
    if (count_in(cmpl_rise, t_clr, t[n-1]) != 0)
      fail($sformatf("irq_cmpl rose before the %0d-th entry", n));
    r = first_after(cmpl_rise, t[n-1]);
    if (r < 0) begin
      fail($sformatf("irq_cmpl did not rise after %0d entries (coal_count %0d)", n, n));
      return;
    end
    measure($sformatf("count %0d: %0d-th entry response to irq_cmpl", n, n), cyc(t[n-1], r), 1,
            LAT_MAX);
    // While set: n - 1 more entries are not counted.
    submit_n(n - 1, more);
    wait_cmds(more);
    // An entry counts on its write response, which can follow the entry seen in memory: the
    // clear comes after every response of these entries, so that none is counted after it.
    resp_times(more, t);
    if (failed()) return;
    if (env.ctl_vif.irq_cmpl !== 1'b1) fail("irq_cmpl fell without a clear");
    clear_cmpl($sformatf("count %0d", n));
    t_clr = $realtime;
    // After the clear: n - 1 entries do not reach the count, the n-th does.
    more.delete();
    submit_n(n - 1, more);
    wait_cmds(more);
    env.wait_cycles(2000);
    if (count_in(cmpl_rise, t_clr, $realtime) != 0)
      fail($sformatf(
           "irq_cmpl rose on %0d entries after the clear (%s)",
           n - 1,
           "entries written while it was pending were counted"
           ));
    cmds.delete();
    submit_n(1, cmds);
    wait_cmds(cmds);
    env.wait_cycles(LAT_MAX + 2);
    resp_times(cmds, t);
    if (failed()) return;
    r = first_after(cmpl_rise, t_clr);
    if (r < 0) fail($sformatf("irq_cmpl did not rise on the %0d-th entry after the clear", n));
    else
      measure($sformatf("count %0d after a clear: entry response to irq_cmpl", n), cyc(t[0], r), 1,
              LAT_MAX);
    clear_cmpl($sformatf("count %0d, second", n));
  endtask

  // Time-out coalescing: the interrupt rises 16 * timeout cycles after the first entry, with
  // later entries inside the window not restarting the timer.
  task timeout_part(int timeout, int count, int gap);
    bnf_desc cmds[$];
    bnf_desc one[$];
    realtime t[$];
    realtime t0;
    realtime r;
    int k;
    set_coal(count, timeout);
    clear_cmpl("time-out set-up");
    t0 = $realtime;
    k  = 3;
    for (int i = 0; i < k; i++) begin
      one.delete();
      submit_n(1, one);
      cmds.push_back(one[0]);
      env.wait_cycles(gap);
    end
    wait_cmds(cmds);
    env.wait_cycles(16 * timeout + 4 * LAT_MAX);
    resp_times(cmds, t);
    if (failed()) return;
    if (count_in(cmpl_rise, t0, t[0] + CLK_PERIOD_NS * (16 * timeout - 1)) != 0)
      fail($sformatf("time-out %0d: irq_cmpl rose before the time-out", timeout));
    r = first_after(cmpl_rise, t0);
    if (r < 0) begin
      fail($sformatf("time-out %0d: irq_cmpl did not rise", timeout));
      return;
    end
    measure($sformatf(
            "time-out %0d (count %0d, entries %0d cycles apart): first entry response to irq_cmpl",
            timeout,
            count,
            cyc(
                t[0], t[k-1]
            ) / (k - 1)
            ), cyc(t[0], r), 16 * timeout, 16 * timeout + LAT_MAX);
    clear_cmpl($sformatf("time-out %0d", timeout));
  endtask

  // Both triggers off: no interrupt.
  task off_part();
    bnf_desc cmds[$];
    realtime t0;
    set_coal(0, 0);
    clear_cmpl("off set-up");
    t0 = $realtime;
    submit_n(3, cmds);
    wait_cmds(cmds);
    env.wait_cycles(3000);
    if (count_in(cmpl_rise, t0, $realtime) != 0) fail("irq_cmpl rose with both triggers off");
  endtask

  // irq_err: rise on an error before its command's completion is written, W1C, mask, unmask.
  task err_part();
    bnf_desc cmds[$];
    bnf_desc d;
    realtime t[$];
    realtime t0;
    realtime tw;
    realtime r;
    logic [31:0] v;
    env.fw.wr(R_ERR_MASK, 32'h0);
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] != 12'h0 || env.ctl_vif.irq_err !== 1'b0)
      fail($sformatf(
           "ERR_STATUS %03h, irq_err %0b before the first error", v[11:0], env.ctl_vif.irq_err));
    t0 = $realtime;
    d  = env.new_desc(8'h1F, RING_MAINT, 0);
    env.submit(d);
    cmds.push_back(d);
    wait_cmds(cmds);
    env.wait_cycles(LAT_MAX + 2);
    resp_times(cmds, t);
    if (failed()) return;
    r = first_after(err_rise, t0);
    if (r < 0) begin
      fail("irq_err did not rise on an invalid descriptor");
      return;
    end
    // The error is raised when the report is applied, before the entry is written.
    measure("irq_err rise to the failed command's entry response", cyc(r, t[0]), -LAT_MAX,
            1_000_000);
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] != 12'h800) fail($sformatf("ERR_STATUS %03h, expected the invalid bit", v[11:0]));
    // W1C
    env.fw.wr(R_ERR_STATUS, 32'h800);
    tw = env.apb.last_end_ns;
    env.wait_cycles(LAT_MAX + 2);
    r = first_after(err_fall, tw - CLK_PERIOD_NS);
    if (r < 0) fail("irq_err did not fall after the write-one-to-clear");
    else measure("ERR_STATUS clear to irq_err low", cyc(tw, r), 1, LAT_MAX);
    // Masked: the error sets ERR_STATUS but not irq_err.
    env.fw.wr(R_ERR_MASK, 32'h800);
    t0 = $realtime;
    cmds.delete();
    d = env.new_desc(8'h1E, RING_MAINT, 0);
    env.submit(d);
    cmds.push_back(d);
    wait_cmds(cmds);
    env.wait_cycles(200);
    if (count_in(err_rise, t0, $realtime) != 0) fail("irq_err rose on a masked error bit");
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] != 12'h800)
      fail($sformatf("ERR_STATUS %03h under the mask, expected the invalid bit", v[11:0]));
    // Unmask, mask again.
    env.fw.wr(R_ERR_MASK, 32'h0);
    tw = env.apb.last_end_ns;
    env.wait_cycles(LAT_MAX + 2);
    r = first_after(err_rise, tw - CLK_PERIOD_NS);
    if (r < 0) fail("irq_err did not rise when its bit was unmasked");
    else measure("unmask to irq_err high", cyc(tw, r), 1, LAT_MAX);
    env.fw.wr(R_ERR_MASK, 32'hFFF);
    tw = env.apb.last_end_ns;
    env.wait_cycles(LAT_MAX + 2);
    r = first_after(err_fall, tw - CLK_PERIOD_NS);
    if (r < 0) fail("irq_err did not fall when its bit was masked");
    else measure("mask to irq_err low", cyc(tw, r), 1, LAT_MAX);
    env.fw.wr(R_ERR_MASK, 32'h0);
    env.fw.wr(R_ERR_STATUS, 32'hFFF);
  endtask

  virtual task body();
    env.set_array_times(300, 1000, 1200);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 85);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    env.mem.wr_lat_min = 4;
    env.mem.wr_lat_max = 30;
    env.mem.b_gap_pct = 10;
    env.mem.record_b = 1'b1;
    init_env();
    if (failed()) return;
    fork
      monitor();
    join_none
    count_part(1);
    if (failed()) return;
    count_part(4);
    if (failed()) return;
    timeout_part(20, 0, 60);
    if (failed()) return;
    timeout_part(40, 8, 150);
    if (failed()) return;
    off_part();
    if (failed()) return;
    err_part();
    bnf_report::info(0, name, $sformatf("MEASURE irq_coalesce: %0d latencies within bounds", n_meas
                     ));
  endtask

endclass
