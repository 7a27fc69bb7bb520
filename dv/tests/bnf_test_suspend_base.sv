// bnf_test_suspend_base: what the suspend and resume tests share.
//
// A monitor of the AXI read channel records the time of every R beat by its address, so a
// test can tell when a descriptor was fetched (the beat that carries its last byte). Helpers
// program SUSP_LIMIT (and tell the die models, for the coverage), start a program or an erase
// and wait until its die is busy with it, find when a completion entry was written, and count
// the programs and erases that ended on a die in a time window (from the die model's records).
virtual class bnf_test_suspend_base extends bnf_test_base;

  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
  } ar_t;

  ar_t ar_q[16][$];
  realtime beat_t[longint unsigned][$];  // beat address -> times of its R beats
  bit mon_started;

  function new(string name, bnf_env env);
    super.new(name, env);
  endfunction

  // Samples the AXI read address and data handshakes between clock edges (both are stable
  // there); a handshake seen now completes at the next rising edge.
  task axi_r_mon();
    forever begin
      @(negedge env.axi_vif.clk);
      if (env.axi_vif.rvalid === 1'b1 && env.axi_vif.rready === 1'b1) begin
        int id;
        id = int'(env.axi_vif.rid);
        if (ar_q[id].size() == 0) begin
          fail($sformatf("AXI read beat on ID %0d without an outstanding burst", id));
        end else begin
          longint unsigned a;
          a = (ar_q[id][0].addr & ~longint'(AXI_SB - 1)) + longint'(ar_q[id][0].beat) * AXI_SB;
          beat_t[a].push_back($realtime + CLK_PERIOD_NS / 2);
          if (ar_q[id][0].beat == ar_q[id][0].len) void'(ar_q[id].pop_front());
          else ar_q[id][0].beat++;
        end
      end
      if (env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1) begin
        ar_t r;
        r.addr = longint'(env.axi_vif.araddr);
        r.len  = int'(env.axi_vif.arlen);
        r.beat = 0;
        ar_q[int'(env.axi_vif.arid)].push_back(r);
      end
    end
  endtask

  task start_mon();
    if (mon_started) return;
    mon_started = 1'b1;
    fork
      axi_r_mon();
    join_none
  endtask

  // Time of the fetch of descriptor d (submitted at or after t0): the first R beat after t0
  // that carries the descriptor's last byte; 0 when not seen.
  function realtime fetch_time(bnf_desc d, realtime t0);
    longint unsigned a;
    a = env.fw.sq_base[d.ring] + DESC_BYTES * d.slot + DESC_BYTES - 1;
    a = a & ~longint'(AXI_SB - 1);
    if (!beat_t.exists(a)) return 0;
    foreach (beat_t[a][i]) if (beat_t[a][i] >= t0) return beat_t[a][i];
    return 0;
  endfunction

  // Time at which the completion entry of d was written (record_writes on); 0 when not seen.
  function realtime cpl_time(bnf_desc d, realtime t0);
    longint unsigned cq_addr;
    if (!env.cpl_of.exists(int'(d.cid))) return 0;
    cq_addr = env.fw.cq_base + 16 * env.cpl_of[int'(d.cid)].cq_index;
    foreach (env.mem.wr_log[i]) begin
      if (env.mem.wr_log[i].time_ns >= t0 && env.mem.wr_log[i].addr <= cq_addr &&
          cq_addr < env.mem.wr_log[i].addr + env.mem.wr_log[i].nbytes)
        return env.mem.wr_log[i].time_ns;
    end
    return 0;
  endfunction

  // SUSP_LIMIT: reads served per suspend and the time limit in units of 64 core cycles.
  task set_susp_limit(int reads, int time_units);
    env.fw.wr(R_SUSP_LIMIT, {time_units[15:0], 8'd0, reads[7:0]});
    foreach (env.dies[d]) begin
      env.dies[d].susp_reads_cfg = reads;
      env.dies[d].susp_time_cfg  = time_units;
    end
  endtask

  // Waits until die is in state st (at most max_cycles core cycles); fails otherwise.
  task wait_die_state(int die, bnf_die_state_e st, int unsigned max_cycles, output bit ok);
    int unsigned n;
    n  = 0;
    ok = 1'b0;
    while (env.dies[die].state() != st) begin
      env.wait_cycles(4);
      n += 4;
      if (n >= max_cycles) begin
        fail($sformatf(
             "die %0d not in state %s within %0d cycles (state %s)",
             die,
             st.name(),
             max_cycles,
             env.dies[die].state().name()
             ));
        return;
      end
    end
    ok = 1'b1;
  endtask

  // Submits a program (erase when is_erase) on die and waits until the die is busy with it.
  task start_pe(bit is_erase, int die, int row, output bnf_desc d, output bit ok);
    if (is_erase) d = env.new_erase(RING_MAINT, die, row);
    else d = env.new_program(RING_HOST_WR, die, row);
    env.submit(d);
    wait_die_state(die, is_erase ? DS_ERASE : DS_PROGRAM, 400_000, ok);
  endtask

  // Programs and erases of die that ended in (t0, t1].
  function int pe_ends(int die, realtime t0, realtime t1);
    int n;
    n = 0;
    foreach (env.dies[die].pe_end_t[i])
    if (env.dies[die].pe_end_t[i] > t0 && env.dies[die].pe_end_t[i] <= t1) n++;
    return n;
  endfunction

  // Suspend commands to die in (t0, t1].
  function int susp_cmds(int die, realtime t0, realtime t1);
    int n;
    n = 0;
    foreach (env.dies[die].susp_cmd_t[i])
    if (env.dies[die].susp_cmd_t[i] > t0 && env.dies[die].susp_cmd_t[i] <= t1) n++;
    return n;
  endfunction

  // The first suspend command to die after t0; 0 when none.
  function realtime first_susp(int die, realtime t0);
    foreach (env.dies[die].susp_cmd_t[i])
    if (env.dies[die].susp_cmd_t[i] > t0) return env.dies[die].susp_cmd_t[i];
    return 0;
  endfunction

  // Times die reached the suspended state, and resumes to die, after t0.
  function int helds_after(int die, realtime t0);
    int n;
    n = 0;
    foreach (env.dies[die].susp_held_t[i]) if (env.dies[die].susp_held_t[i] > t0) n++;
    return n;
  endfunction

  function int resumes_after(int die, realtime t0);
    int n;
    n = 0;
    foreach (env.dies[die].resume_t[i]) if (env.dies[die].resume_t[i] > t0) n++;
    return n;
  endfunction

  // The last resume to die after t0; 0 when none.
  function realtime last_resume(int die, realtime t0);
    realtime t;
    t = 0;
    foreach (env.dies[die].resume_t[i])
    if (env.dies[die].resume_t[i] > t0) t = env.dies[die].resume_t[i];
    return t;
  endfunction

  // A program or erase of die ended after t0 and before the last resume to die after t0.
  function bit pe_end_before_resume(int die, realtime t0);
    realtime t_res;
    t_res = last_resume(die, t0);
    foreach (env.dies[die].pe_end_t[i])
    if (env.dies[die].pe_end_t[i] > t0 && env.dies[die].pe_end_t[i] < t_res) return 1'b1;
    return 1'b0;
  endfunction

  // The retry ladder and the soft reads of one page read while a program or erase (op) of die
  // is suspended, from the die's records after t0: the first read, one re-read per retry step
  // and three soft reads; each retry step's and each soft read's offset among the reads served
  // while suspended (from record rd_idx0 on); at least one read-offset change per retry step
  // (from feature count feat0 on); and the operation not ended before its resume. pfx starts
  // each failure message. Returns the number of array reads of the page.
  function int check_ladder_suspended(string pfx, string op, int die, int row, realtime t0,
                                      int rd_idx0, int feat0);
    int n_row;
    int n_feat;
    int offs[int];
    n_row = 0;
    foreach (env.dies[die].read_cmd_t[i])
    if (env.dies[die].read_cmd_t[i] > t0 && env.dies[die].read_cmd_row[i] == row) n_row++;
    for (int i = rd_idx0; i < env.dies[die].susp_rd_row.size(); i++)
    if (env.dies[die].susp_rd_row[i] == row) offs[env.dies[die].susp_rd_offset[i]]++;
    if (n_row != 1 + env.fw.retry_steps + 3)
      fail($sformatf(
           "%s%0d array reads of the page, expected %0d", pfx, n_row, 4 + env.fw.retry_steps));
    for (int s = 0; s < env.fw.retry_steps; s++) begin
      int o;
      o = int'($signed(env.fw.retry_set[s][7:0]));
      if (!offs.exists(o))
        fail($sformatf(
             "%sno read at the offset %0d of retry step %0d while suspended", pfx, o, s + 1));
    end
    foreach (env.fw.soft_set[k]) begin
      int o;
      o = (env.fw.soft_set[k] >= 8) ? 0 : int'($signed(env.fw.retry_set[env.fw.soft_set[k]][7:0]));
      if (!offs.exists(o))
        fail($sformatf("%sno soft read at the offset %0d while suspended", pfx, o));
    end
    n_feat = int'(env.dies[die].n_susp_feat) - feat0;
    if (n_feat < env.fw.retry_steps)
      fail($sformatf(
           "%s%0d read-offset changes while suspended, expected at least %0d",
           pfx,
           n_feat,
           env.fw.retry_steps
           ));
    if (pe_end_before_resume(die, t0)) fail($sformatf("%sthe %s ended before its resume", pfx, op));
    return n_row;
  endfunction

  // The die's suspend, resume, array read and program or erase end times in [t0, t1], in
  // microseconds, for a failure message.
  function string die_story(int die, realtime t0, realtime t1);
    string s;
    s = "";
    foreach (env.dies[die].susp_cmd_t[i])
    if (env.dies[die].susp_cmd_t[i] >= t0 && env.dies[die].susp_cmd_t[i] <= t1)
      s = {s, $sformatf(" suspend@%0.1f", env.dies[die].susp_cmd_t[i] / 1000.0)};
    foreach (env.dies[die].resume_t[i])
    if (env.dies[die].resume_t[i] >= t0 && env.dies[die].resume_t[i] <= t1)
      s = {s, $sformatf(" resume@%0.1f", env.dies[die].resume_t[i] / 1000.0)};
    foreach (env.dies[die].read_cmd_t[i])
    if (env.dies[die].read_cmd_t[i] >= t0 && env.dies[die].read_cmd_t[i] <= t1)
      s = {
        s,
        $sformatf(
            " read(%05h)@%0.1f", env.dies[die].read_cmd_row[i], env.dies[die].read_cmd_t[i] / 1000.0
        )
      };
    foreach (env.dies[die].pe_end_t[i])
    if (env.dies[die].pe_end_t[i] >= t0 && env.dies[die].pe_end_t[i] <= t1)
      s = {
        s,
        $sformatf(
            " %s-end@%0.1f",
            (env.dies[die].pe_end_kind[i] == DS_ERASE) ? "E" : "P",
            env.dies[die].pe_end_t[i] / 1000.0
        )
      };
    return s;
  endfunction

  // A die on channel ch other than the one given (-1 when the channel has one die).
  function int other_die(int die);
    int ch;
    ch = die / DIES_PER_CH;
    for (int d = ch * DIES_PER_CH; d < (ch + 1) * DIES_PER_CH; d++) if (d != die) return d;
    return -1;
  endfunction

endclass
