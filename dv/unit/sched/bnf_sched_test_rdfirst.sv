// bnf_sched_test_rdfirst: the reads-first state after a suspended operation is bounded (Die
// scheduler page, "Suspend and resume", S9; rule 5). One die, suspend on, cfg_susp_reads = 1 and
// an age limit of one unit. Each round: a long program P is issued, a second operation X (a
// program in the first round, an erase in the second) is queued behind it and ages, a host read
// suspends P and is served, P is resumed, and three host reads R arrive and wait for P's end.
// From P's done on, a stream of host reads keeps three reads of the die queued. The page's rules
// give the order of the die's operations after P's done: the reads R first (they were queued
// when the suspended program ended, and X, older than all of them, does not age meanwhile), then
// X (the oldest aged head once the R have been issued), before any read of the stream. The test
// fails if X goes before an R, or if a read of the stream goes before X. The ordering model
// checks every operation against the same rules.
class bnf_sched_test_rdfirst extends bnf_sched_test_base;
  localparam int AGE = 1;
  localparam int DIE = 0;  // channel 0, chip enable 0
  localparam int N_WAIT = 3;  // reads waiting for the resumed program's end
  localparam int P_DUR = 1500;  // cycles of the suspended program
  localparam int QUIET = 30;  // cycles after its done before the stream starts
  localparam int STREAM_MAX = 24;  // stream reads issued before X at most (then the test fails)
  localparam int STEP_MAX = 40000;  // cycles a round may take

  bnf_sched_cmd want[$];  // commands to offer, in order
  int blk_next;
  string round_err;
  int n_rounds;
  int n_stream_before[2];  // stream reads issued before X, per round
  int n_wait_before[2];  // waiting reads issued before X, per round

  function new(string name, sched_vif_t vif);
    super.new(name, vif);
    blk_next  = 16;
    round_err = "";
    n_rounds  = 0;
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
    kn.sp_en = 1;
    kn.sp_reads = 1;
    kn.sp_time = 1024;
    kn.sp_cross_pct = 0;
    kn.age_limit = AGE;
  endfunction

  // The next planned command for tag t, if any.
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

  // The operation of die DIE taken in the cycle just stepped: its kind, else -1.
  function int die_op(output int tag);
    tag = -1;
    if (!mon.op_fire[0] || int'(vif.sd_op_ce[0+:CE_W]) != DIE) return -1;
    tag = int'(vif.sd_op_tag[0+:TAG_W]);
    return int'(vif.sd_op_kind[0+:4]);
  endfunction

  // Step until cmd c has been accepted; false on an error or after STEP_MAX cycles.
  task wait_acc(bnf_sched_cmd c, output bit ok);
    int n;
    n  = 0;
    ok = 1'b1;
    while (ok && !(c.tag >= 0 && tags.state[c.tag] == bnf_sched_tags::T_QUEUED &&
                   tags.cmd[c.tag] == c)) begin
      step(ok);
      if (++n > STEP_MAX) begin
        fail_reason = "a planned command was not accepted";
        ok = 1'b0;
      end
    end
  endtask

  // One round with a second operation of kind x_kind.
  task round(int r, int x_kind, output bit ok);
    bnf_sched_cmd p;
    bnf_sched_cmd x;
    bnf_sched_cmd rd0;
    bnf_sched_cmd rw[$];
    bnf_sched_cmd st[$];  // stream reads not yet issued
    int k;
    int tg;
    int n;
    int n_rw_left;
    bit seen_susp;
    bit x_done;
    longint t_end;
    longint t_x;
    string xname;
    xname = (x_kind == OPK_PROGRAM) ? "program" : "erase";
    ok = 1'b1;
    // the suspended program, long
    kn.dur_min = P_DUR;
    kn.dur_max = P_DUR;
    p = plan(OPK_PROGRAM, RING_HOST_WR);
    n = 0;
    while (ok) begin
      step(ok);
      if (ok && die_op(tg) == OPK_PROGRAM && p.tag >= 0 && tg == p.tag) break;
      if (++n > STEP_MAX) begin
        fail_reason = "the long program was not issued";
        ok = 1'b0;
      end
    end
    // (the sequencer agent takes the operation's time in the next cycle)
    if (ok) step(ok);
    if (!ok) return;
    kn.dur_min = 20;
    kn.dur_max = 40;
    // the second operation, then a read that suspends the program
    x = plan(x_kind, (x_kind == OPK_PROGRAM) ? RING_HOST_WR : RING_MAINT);
    wait_acc(x, ok);
    if (!ok) return;
    t_x = cycle;
    rd0 = plan(OPK_READ, RING_HOST_RD);
    seen_susp = 1'b0;
    n = 0;
    while (ok) begin
      step(ok);
      k = die_op(tg);
      if (k == OPK_SUSPEND) seen_susp = 1'b1;
      if (k == OPK_RESUME) break;
      if (k == x_kind && tg == x.tag) begin
        fail_reason = $sformatf("round %0d: the second operation went during the suspend", r);
        ok = 1'b0;
      end
      if (++n > STEP_MAX) begin
        fail_reason = $sformatf("round %0d: no resume", r);
        ok = 1'b0;
      end
    end
    if (!ok) return;
    if (!seen_susp) begin
      fail_reason = $sformatf("round %0d: resume without a suspend", r);
      ok = 1'b0;
      return;
    end
    // reads that wait for the resumed program's end
    for (int i = 0; i < N_WAIT; i++) rw.push_back(plan(OPK_READ, RING_HOST_RD));
    foreach (rw[i]) begin
      wait_acc(rw[i], ok);
      if (!ok) return;
    end
    // the program's done
    n = 0;
    t_end = -1;
    while (ok && t_end < 0) begin
      step(ok);
      k = die_op(tg);
      if (k >= 0 && k != OPK_SUSPEND && k != OPK_RESUME) begin
        fail_reason = $sformatf("round %0d: operation kind %0d tag %0d before the resumed %s", r, k,
                                tg, "program's end");
        ok = 1'b0;
      end
      if (mon.done_fire[0] && int'(vif.cs_done_ce[0+:CE_W]) == DIE &&
          int'(vif.cs_done_kind[0+:4]) == OPK_PROGRAM && int'(vif.cs_done_tag[0+:TAG_W]) == p.tag)
        t_end = cycle;
      if (++n > STEP_MAX) begin
        fail_reason = $sformatf("round %0d: the resumed program did not end", r);
        ok = 1'b0;
      end
    end
    if (!ok) return;
    if (t_end - t_x < 64 * (AGE + 2)) begin
      fail_reason =
          $sformatf("round %0d: the second operation had not aged (%0d cycles)", r, t_end - t_x);
      ok = 1'b0;
      return;
    end
    // the order of the die's operations from the done on, with the stream
    n_rw_left = N_WAIT;
    n_stream_before[r] = 0;
    n_wait_before[r] = 0;
    x_done = 1'b0;
    n = 0;
    while (ok && !(x_done && cycle > t_x + 300)) begin
      if (cycle >= t_end + QUIET && !x_done && want.size() == 0 && st.size() + n_rw_left < N_WAIT)
        st.push_back(plan(OPK_READ, RING_HOST_RD));
      step(ok);
      if (!ok) break;
      k = die_op(tg);
      if (k == OPK_READ) begin
        bit hit;
        hit = 1'b0;
        foreach (rw[i]) begin
          if (rw[i].tag == tg && tags.cmd[tg] == rw[i]) begin
            hit = 1'b1;
            rw.delete(i);
            n_rw_left--;
            if (!x_done) n_wait_before[r]++;
            break;
          end
        end
        if (!hit) begin
          foreach (st[i]) begin
            if (st[i].tag == tg) begin
              st.delete(i);
              break;
            end
          end
          if (!x_done) begin
            n_stream_before[r]++;
            if (n_rw_left == 0) begin
              fail_reason = $sformatf(
                  "round %0d: a stream read went before the aged %s once the %0d %s",
                  r,
                  xname,
                  N_WAIT,
                  "reads that waited for the resumed program had been issued"
              );
              ok = 1'b0;
            end
          end
        end
      end else if (k == x_kind && tg == x.tag) begin
        x_done = 1'b1;
        t_x = cycle;
        if (n_rw_left != 0) begin
          fail_reason = $sformatf(
              "round %0d: the aged %s went before %0d of the reads that waited for the %s",
              r,
              xname,
              n_rw_left,
              "resumed program"
          );
          ok = 1'b0;
        end
      end
      if (ok && n_stream_before[r] > STREAM_MAX) begin
        fail_reason = $sformatf("round %0d: %0d stream reads went before the aged %s", r,
                                n_stream_before[r], xname);
        ok = 1'b0;
      end
      if (ok && ++n > STEP_MAX) begin
        fail_reason = $sformatf("round %0d: the second operation was not issued", r);
        ok = 1'b0;
      end
    end
    if (!ok) return;
    $display("%s: round %0d: %0d waiting reads, then the aged %s, %0d stream reads before it",
             name, r, n_wait_before[r], xname, n_stream_before[r]);
    // drain the round
    n = 0;
    while (ok && (tags.n_used() != 0 || want.size() != 0 || !model.idle())) begin
      step(ok);
      if (++n > DRAIN_LIMIT) begin
        fail_reason = $sformatf("round %0d: drain: %s", r, model.pending_str());
        ok = 1'b0;
      end
    end
    n_rounds++;
  endtask

  virtual task body(output bit ok);
    round(0, OPK_PROGRAM, ok);
    if (ok) round(1, OPK_ERASE, ok);
  endtask

  virtual function string check_end();
    $display("MEASURE %s_%s stream_reads_before_aged program %0d erase %0d", name, CFG_NAME,
             n_stream_before[0], n_stream_before[1]);
    $display("%s: %0d ends of suspended operations, %0d reads queued at them", name,
             model.n_rf_start, model.n_rf_marked);
    if (n_rounds != 2) return $sformatf("%0d of 2 rounds ran", n_rounds);
    if (model.n_rf_start < 2) return "the model saw no end of a suspended operation";
    if (n_wait_before[0] != N_WAIT || n_wait_before[1] != N_WAIT)
      return "the waiting reads did not all go before the aged operation";
    if (model.n_ops_cls[2] < 3 || model.n_ops_cls[3] < 1) return "too few programs or erases";
    return "";
  endfunction
endclass
