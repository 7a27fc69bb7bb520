// bnf_sched_test_susp_left: a suspend for a read that has left (Die scheduler page, "Suspend and
// resume", S1, S2, S5, S10; Channel sequencer page, "Suspend and resume"; Interfaces page,
// sd_rd_wait and the done of OPK_SUSPEND). One die on channel 1, suspend on; the sequencer
// agent gives programs and erases PRE cycles (data-in, command phases) before their busy wait
// in the withdrawn rounds. Four rounds, a long program or erase X in each:
//   - withdrawn (a program, then an erase): a host read A reaches its queue head during X's
//     PRE cycles, the suspend is decided and sent, and A is aborted; when X's busy wait starts
//     no read waits (sd_rd_wait clear), so the agent withdraws the suspend: done with ABORTED
//     and susp_done 0, no suspend command. X must then run on: no resume, no read, no done, no
//     suspend event;
//   - early abort (a program, then an erase; X in its busy wait from the start): two host reads
//     C1 and C2, each aborted in the cycle after its acceptance (before it can be an eligible
//     queue head; C2 behind C1, whose leave is reported after C2's abort), must not make the
//     die request a suspend.
// Then, in every round, a host read B arriving in X's busy time suspends X (its one suspend not
// spent) within SUSP_MAX cycles and is issued while X is suspended; X is resumed and completes
// once, reported with the status the agent gave it. Exactly one suspend command reaches the
// agent's bus and exactly one suspend event (sd_perf_susp) comes for the die per round, B's,
// with cross = 0. The ordering model and the bound checkers check every operation on top.
class bnf_sched_test_susp_left extends bnf_sched_test_base;
  localparam int DIE = DIES_PER_CH + 1;  // channel 1, chip enable 1
  localparam int CH = DIE / DIES_PER_CH;
  localparam int CE = DIE % DIES_PER_CH;
  localparam int PRE = 400;  // cycles of X before its busy wait (withdrawn rounds)
  localparam int X_DUR = 3000;  // busy time of X
  localparam int RUN_ON = 300;  // cycles X runs on after the withdrawal before B arrives
  localparam int ABORT_AFTER = 20;  // A is aborted this many cycles after its acceptance at least
  // cycles from a read's acceptance to its suspend on sd_op: the ordering model's bound
  // (insertion, the request register, the pick stages and the operation register fit well in it)
  localparam int SUSP_MAX = 64;
  localparam int QUIET = 40;  // cycles after the early-aborted reads left in which no suspend comes
  localparam int STEP_MAX = 20000;  // cycles a wait may take

  bnf_sched_cmd want[$];
  int blk_next;
  int n_rounds;
  int susp_lat[4];  // cycles from B's or D's acceptance to its suspend, per round

  function new(string name, sched_vif_t vif);
    super.new(name, vif);
    blk_next = 32;
    n_rounds = 0;
  endfunction

  virtual function void configure();
    kn.n_cmds = 1000000;  // the rounds offer their commands (gen_cmd) and drain them
    kn.cmd_pct = 100;
    kn.die_lo = DIE;
    kn.die_hi = DIE;
    kn.stg_start_max = 2;
    kn.stg_gap_max = 1;
    kn.fail_pct = 0;
    kn.dur_min = 20;
    kn.dur_max = 40;
    kn.cw_dly_max = 2;
    kn.cw_gap_max = 1;
    kn.cw_ready_pct = 100;
    kn.done_ready_pct = 100;
    kn.op_ready_pct = 100;
    kn.sp_en = 1;
    kn.sp_reads = 8;
    kn.sp_time = 1024;
    kn.sp_cross_pct = 0;
  endfunction

  virtual function bnf_sched_cmd gen_cmd(int t);
    bnf_sched_cmd c;
    if (want.size() == 0) return null;
    c = want.pop_front();
    c.tag = t;
    return c;
  endfunction

  // Plan a command of die DIE to a block of its own.
  function bnf_sched_cmd plan(int kind, int ring);
    bnf_sched_cmd c;
    c = new();
    c.tag = -1;
    c.kind = kind;
    c.ring = ring;
    c.die = DIE;
    c.row = {12'(blk_next), 8'($urandom)};
    blk_next++;
    c.code = $urandom_range(NUM_CODES - 1);
    c.faddr = 8'($urandom);
    c.fdata = $urandom;
    c.nopair = 1'b1;
    c.nocache = 1'b1;
    fill_plan(c);
    want.push_back(c);
    return c;
  endfunction

  // The operation for die DIE taken in the cycle just stepped: its kind and tag, else -1.
  function int die_op(output int tag);
    tag = -1;
    if (!mon.op_fire[CH] || int'(vif.sd_op_ce[CH*CE_W+:CE_W]) != CE) return -1;
    tag = int'(vif.sd_op_tag[CH*TAG_W+:TAG_W]);
    return int'(vif.sd_op_kind[CH*4+:4]);
  endfunction

  // The done of die DIE taken at the cs_done port in the cycle just stepped: its kind, else -1.
  function int die_done(output int status, output bit susp_done);
    status = -1;
    susp_done = 1'b0;
    if (!mon.done_fire[CH] || int'(vif.cs_done_ce[CH*CE_W+:CE_W]) != CE) return -1;
    status = int'(vif.cs_done_status[CH*8+:8]);
    susp_done = vif.cs_done_susp_done[CH];
    return int'(vif.cs_done_kind[CH*4+:4]);
  endfunction

  // A suspend event for die DIE in the cycle just stepped (-1 none, else its cross bit).
  function int die_event();
    if (vif.sd_perf_susp_valid !== 1'b1 || int'(vif.sd_perf_susp_die) != DIE) return -1;
    return int'(vif.sd_perf_susp_cross);
  endfunction

  function bit accepted(bnf_sched_cmd c);
    return c.tag >= 0 && tags.cmd[c.tag] == c && tags.state[c.tag] != bnf_sched_tags::T_OFFERED;
  endfunction

  // Step until cmd c has been accepted.
  task wait_acc(bnf_sched_cmd c, output bit ok);
    int n;
    n  = 0;
    ok = 1'b1;
    while (ok) begin
      if (accepted(c)) break;
      step(ok);
      if (ok && ++n > STEP_MAX) begin
        fail_reason = "a planned command was not accepted";
        ok = 1'b0;
      end
    end
  endtask

  // One round: X of kind xk; withdrawn (a) or early abort (b).
  task round(int r, int xk, bit withdrawn, output bit ok);
    bnf_sched_cmd x;
    bnf_sched_cmd a;
    bnf_sched_cmd b;
    bnf_sched_cmd c1;
    bnf_sched_cmd c2;
    string rn;
    int k;
    int tg;
    int st;
    bit sd;
    int ev;
    int n;
    int n_ev;
    int n_x_done;
    int x_status;
    int x_rep_status;
    int cmds0;
    int wdrs0;
    longint t_acc;
    longint t_sp;
    bit seen_sp_done;
    bit seen_b;
    bit seen_res;
    longint t_ab2;
    longint t_lv1;
    int n_quiet;
    string xn;
    string how;
    xn = "erase";
    if (xk == OPK_PROGRAM) xn = "program";
    how = "early abort";
    if (withdrawn) how = "withdrawn suspend";
    rn = $sformatf("round %0d (%s, %s)", r, xn, how);
    ok = 1'b1;
    n_ev = 0;
    n_x_done = 0;
    x_status = -1;
    x_rep_status = -1;
    cmds0 = cs[CH].sp_cmds[CE];
    wdrs0 = cs[CH].sp_wdrs[CE];
    // X, long, with its PRE cycles before the busy wait in the withdrawn rounds
    kn.dur_min = X_DUR;
    kn.dur_max = X_DUR;
    kn.pe_pre_min = withdrawn ? PRE : 0;
    kn.pe_pre_max = withdrawn ? PRE : 0;
    x = plan(xk, (xk == OPK_PROGRAM) ? RING_HOST_WR : RING_MAINT);
    n = 0;
    while (ok) begin
      step(ok);
      if (ok && die_op(tg) == xk && x.tag >= 0 && tg == x.tag) break;
      if (ok && ++n > STEP_MAX) begin
        fail_reason = $sformatf("%s: X was not issued", rn);
        ok = 1'b0;
      end
    end
    // (the sequencer agent takes the operation's time in the next cycle)
    if (ok) step(ok);
    if (!ok) return;
    kn.dur_min = 20;
    kn.dur_max = 40;
    kn.pe_pre_min = 0;
    kn.pe_pre_max = 0;
    if (withdrawn) begin
      // A reaches its queue head in X's PRE cycles; the suspend goes out, then A is aborted
      a = plan(OPK_READ, RING_HOST_RD);
      wait_acc(a, ok);
      if (!ok) return;
      t_acc = cycle;
      t_sp = -1;
      n = 0;
      while (ok && t_sp < 0) begin
        step(ok);
        if (!ok) break;
        k = die_op(tg);
        if (k == OPK_SUSPEND) t_sp = cycle;
        else if (k >= 0) begin
          fail_reason = $sformatf("%s: operation kind %0d before A's suspend", rn, k);
          ok = 1'b0;
        end
        if (ok && ++n > SUSP_MAX) begin
          fail_reason = $sformatf("%s: no suspend %0d cycles after A's acceptance", rn, n);
          ok = 1'b0;
        end
      end
      if (ok) step(ok);
      if (!ok) return;
      if (!cs[CH].sp_mark[CE]) begin
        fail_reason = $sformatf("%s: A's suspend was not taken before X's busy wait", rn);
        ok = 1'b0;
        return;
      end
      while (ok && cycle < t_acc + ABORT_AFTER) step(ok);
      if (!ok) return;
      if (!cs[CH].sp_mark[CE] || cs[CH].pre[CE] < PRE / 2) begin
        fail_reason = $sformatf("%s: X's busy wait would start too soon after A's abort", rn);
        ok = 1'b0;
        return;
      end
      qm.abort_at[a.tag] = cycle;
      // the suspend's done: withdrawn (no read waits at X's busy wait); nothing else meanwhile
      seen_sp_done = 1'b0;
      n = 0;
      while (ok && !seen_sp_done) begin
        step(ok);
        if (!ok) break;
        k = die_op(tg);
        if (k >= 0) begin
          fail_reason =
              $sformatf("%s: operation kind %0d tag %0d before the suspend's done", rn, k, tg);
          ok = 1'b0;
        end
        if (die_event() >= 0) n_ev++;
        k = die_done(st, sd);
        if (k == OPK_SUSPEND) begin
          seen_sp_done = 1'b1;
          if (st != ST_ABORTED || sd) begin
            fail_reason = $sformatf(
                "%s: the suspend was not withdrawn (status %0h, susp_done %0b): %s",
                rn,
                st,
                sd,
                "sd_rd_wait was set at X's busy wait, after A had left"
            );
            ok = 1'b0;
          end
        end else if (k >= 0) begin
          fail_reason = $sformatf("%s: done kind %0d before the suspend's done", rn, k);
          ok = 1'b0;
        end
        if (ok && ++n > PRE + STEP_MAX) begin
          fail_reason = $sformatf("%s: no done of the suspend", rn);
          ok = 1'b0;
        end
      end
      if (!ok) return;
      if (cs[CH].sp_cmds[CE] != cmds0 || cs[CH].sp_wdrs[CE] != wdrs0 + 1) begin
        fail_reason = $sformatf(
            "%s: %0d suspend commands on the bus, %0d withdrawn (expected 0, 1)",
            rn,
            cs[CH].sp_cmds[CE] - cmds0,
            cs[CH].sp_wdrs[CE] - wdrs0
        );
        ok = 1'b0;
        return;
      end
      // X runs on: nothing for the die, no event
      for (int i = 0; i < RUN_ON && ok; i++) begin
        step(ok);
        if (!ok) break;
        k = die_op(tg);
        if (k >= 0) begin
          fail_reason = $sformatf(
              "%s: operation kind %0d tag %0d to the die after the withdrawn suspend", rn, k, tg);
          ok = 1'b0;
        end
        if (die_event() >= 0) n_ev++;
        if (die_done(st, sd) >= 0) begin
          fail_reason = $sformatf("%s: a done of the die while X runs on", rn);
          ok = 1'b0;
        end
      end
      if (!ok) return;
      if (n_ev != 0) begin
        fail_reason = $sformatf("%s: %0d suspend events for the withdrawn suspend", rn, n_ev);
        ok = 1'b0;
        return;
      end
    end else begin
      // C1 and C2, each aborted in the cycle after its acceptance: no suspend
      for (int i = 0; i < 50 && ok; i++) step(ok);
      if (!ok) return;
      c1 = plan(OPK_READ, RING_HOST_RD);
      c1.abort_dly = 0;
      c2 = plan(OPK_READ, RING_HOST_RD);
      c2.abort_dly = 0;
      t_ab2 = -1;
      t_lv1 = -1;
      n = 0;
      n_quiet = 0;
      while (ok && n_quiet < QUIET) begin
        step(ok);
        if (!ok) break;
        if (accepted(c2) && vif.qm_abort_valid && int'(vif.qm_abort_tag) == c2.tag) t_ab2 = cycle;
        if (accepted(c1) && mon.sd_done_fire && int'(vif.sd_done_tag) == c1.tag && t_lv1 < 0)
          t_lv1 = cycle;
        k = die_op(tg);
        if (k == OPK_SUSPEND) begin
          fail_reason = $sformatf(
              "%s: suspend for the die with no read waiting (C1 and C2 aborted before %s)",
              rn,
              "they could be eligible queue heads"
          );
          ok = 1'b0;
        end else if (k >= 0) begin
          fail_reason = $sformatf("%s: operation kind %0d tag %0d to the die", rn, k, tg);
          ok = 1'b0;
        end
        if (die_event() >= 0) n_ev++;
        if (accepted(c1) && accepted(c2) && tags.done_seen[c1.tag] && tags.done_seen[c2.tag])
          n_quiet++;
        if (ok && ++n > STEP_MAX) begin
          fail_reason = $sformatf("%s: C1 and C2 did not leave", rn);
          ok = 1'b0;
        end
      end
      if (!ok) return;
      $display("%s: %s: C2 aborted in cycle %0d, C1's leave reported in cycle %0d", name, rn,
               t_ab2, t_lv1);
      if (t_ab2 < 0 || t_lv1 <= t_ab2) begin
        fail_reason = $sformatf("%s: C1 had left before C2 was aborted", rn);
        ok = 1'b0;
        return;
      end
    end
    // X is still in its busy time: B (or D) suspends it
    if (!cs[CH].active[CE] || cs[CH].timer[CE] == 0 || cs[CH].pre[CE] != 0) begin
      fail_reason = $sformatf("%s: X is not in its busy wait when B arrives", rn);
      ok = 1'b0;
      return;
    end
    b = plan(OPK_READ, RING_HOST_RD);
    wait_acc(b, ok);
    if (!ok) return;
    t_acc = cycle;
    t_sp = -1;
    seen_sp_done = 1'b0;
    seen_b = 1'b0;
    seen_res = 1'b0;
    n = 0;
    while (ok && (n_x_done == 0 || !tags.done_seen[x.tag])) begin
      step(ok);
      if (!ok) break;
      k = die_op(tg);
      if (k == OPK_SUSPEND) begin
        if (t_sp >= 0) begin
          fail_reason = $sformatf("%s: second suspend of X", rn);
          ok = 1'b0;
        end
        t_sp = cycle;
        susp_lat[r] = int'(t_sp - t_acc);
        if (t_sp - t_acc > SUSP_MAX) begin
          fail_reason = $sformatf(
              "%s: B's suspend %0d cycles after its acceptance (bound %0d)",
              rn,
              t_sp - t_acc,
              SUSP_MAX
          );
          ok = 1'b0;
        end
      end else if (k == OPK_READ && tg == b.tag) begin
        seen_b = 1'b1;
        if (!seen_sp_done || seen_res) begin
          fail_reason = $sformatf("%s: B issued while X was not suspended", rn);
          ok = 1'b0;
        end
      end else if (k == OPK_RESUME) begin
        seen_res = 1'b1;
        if (!seen_b) begin
          fail_reason = $sformatf("%s: X resumed before B was issued", rn);
          ok = 1'b0;
        end
      end else if (k >= 0) begin
        fail_reason = $sformatf("%s: operation kind %0d tag %0d to the die", rn, k, tg);
        ok = 1'b0;
      end
      ev = die_event();
      if (ev >= 0) begin
        n_ev++;
        if (ev != 0) begin
          fail_reason = $sformatf("%s: B's suspend event says cross", rn);
          ok = 1'b0;
        end
      end
      k = die_done(st, sd);
      if (k == OPK_SUSPEND) begin
        seen_sp_done = 1'b1;
        if (st != ST_OK || sd) begin
          fail_reason = $sformatf(
              "%s: B's suspend did not hold X (status %0h, susp_done %0b): %s",
              rn,
              st,
              sd,
              "sd_rd_wait was clear while B waited"
          );
          ok = 1'b0;
        end
      end else if (k == xk && int'(vif.cs_done_tag[CH*TAG_W+:TAG_W]) == x.tag) begin
        n_x_done++;
        x_status = st;
        if (!seen_res) begin
          fail_reason = $sformatf("%s: X completed before its resume", rn);
          ok = 1'b0;
        end
      end
      if (ok && mon.sd_done_fire && int'(vif.sd_done_tag) == x.tag)
        x_rep_status = int'(vif.sd_done_status);
      if (ok && ++n > X_DUR + STEP_MAX) begin
        fail_reason = $sformatf("%s: X did not complete", rn);
        ok = 1'b0;
      end
    end
    if (!ok) return;
    // drain the round
    n = 0;
    while (ok && (tags.n_used() != 0 || want.size() != 0 || !model.idle())) begin
      step(ok);
      if (!ok) break;
      if (die_event() >= 0) n_ev++;
      if (++n > DRAIN_LIMIT) begin
        fail_reason = $sformatf("%s: drain: %s", rn, model.pending_str());
        ok = 1'b0;
      end
    end
    if (!ok) return;
    if (t_sp < 0 || !seen_b || !seen_res) begin
      fail_reason = $sformatf(
          "%s: B did not suspend X (suspend %0b, B %0b, resume %0b)",
          rn,
          t_sp >= 0,
          seen_b,
          seen_res
      );
      ok = 1'b0;
      return;
    end
    if (n_x_done != 1 || x_rep_status != x_status) begin
      fail_reason = $sformatf(
          "%s: X: %0d dones, reported with status %0h for a done with %0h",
          rn,
          n_x_done,
          x_rep_status,
          x_status
      );
      ok = 1'b0;
      return;
    end
    if (n_ev != 1) begin
      fail_reason = $sformatf("%s: %0d suspend events for the die (expected 1, B's)", rn, n_ev);
      ok = 1'b0;
      return;
    end
    if (cs[CH].sp_cmds[CE] != cmds0 + 1) begin
      fail_reason = $sformatf("%s: %0d suspend commands on the bus (expected 1, B's)", rn,
                              cs[CH].sp_cmds[CE] - cmds0);
      ok = 1'b0;
      return;
    end
    $display("%s: %s: B suspended X %0d cycles after its acceptance", name, rn, susp_lat[r]);
    n_rounds++;
  endtask

  virtual task body(output bit ok);
    round(0, OPK_PROGRAM, 1'b1, ok);
    if (ok) round(1, OPK_ERASE, 1'b1, ok);
    if (ok) round(2, OPK_PROGRAM, 1'b0, ok);
    if (ok) round(3, OPK_ERASE, 1'b0, ok);
  endtask

  virtual function string check_end();
    $display("MEASURE %s_%s read_to_suspend_cycles %0d %0d %0d %0d", name, CFG_NAME, susp_lat[0],
             susp_lat[1], susp_lat[2], susp_lat[3]);
    $display("%s: %0d suspends, %0d withdrawn, %0d held; %0d taken before the busy wait", name,
             model.n_susp, model.n_susp_wdr, model.n_susp_held, cs[CH].n_sp_early);
    if (n_rounds != 4) return $sformatf("%0d of 4 rounds ran", n_rounds);
    if (model.n_susp_wdr != 2)
      return $sformatf("the model saw %0d withdrawn suspends, not 2", model.n_susp_wdr);
    return "";
  endfunction
endclass
