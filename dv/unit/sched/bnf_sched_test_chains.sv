// bnf_sched_test_chains: same-block order (rules 2 and 3). Random phase: commands of every
// class to two blocks of four dies, so most commands wait for a predecessor and chains grow
// to three and more; programs stage slowly; some commands are aborted or fail staging inside a
// chain and some dies go offline. Directed phase: a program whose staging is late, then a host
// read of the same block that is aborted while it waits, then a host read of the same block;
// the second read must not reach the die before the program (the requirements: commands to the
// same block keep submission order). Read-after-read phase, last (rule 3): behind a long read
// of another block, reads P and S of one block, a program W, reads T and U of that block; S is
// aborted while P is on the die. S waits only for P's issue, so it must leave (ABORTED) while P
// is still on the die (the model's leave bound is far below P's time), W then waits only for
// the die, T waits for W's done, and U only for T's issue.
class bnf_sched_test_chains extends bnf_sched_test_base;
  localparam int RAR_DUR = 1500;  // sequencer time of each operation in the last phase
  int mode;  // 0 random, 1 directed, 2 read after read
  int dstep;

  function new(string name, sched_vif_t vif);
    super.new(name, vif);
    mode  = 0;
    dstep = 0;
  endfunction

  virtual function void configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 800 : 400;
    kn.cmd_pct = 70;
    kn.n_blocks = 2;
    kn.die_hi = (NDIE > 4) ? 3 : NDIE - 2;
    kn.w_hrd = 35;
    kn.w_brd = 15;
    kn.w_wr = 25;
    kn.w_er = 15;
    kn.w_maint = 10;
    kn.stg_start_max = 80;
    kn.stg_gap_max = 30;
    kn.stg_err_pct = 5;
    kn.abort_pct = 10;
    kn.abort_dly_max = 150;
    kn.offline_pm = 2;
    kn.dur_min = 10;
    kn.dur_max = 80;
  endfunction

  // A command of the directed phases, to the highest die, which the random phase did not use.
  function bnf_sched_cmd dir_cmd(int t, int kind, int blk, int page);
    bnf_sched_cmd c;
    c = new();
    c.tag = t;
    c.die = NDIE - 1;
    c.row = {12'(blk), 8'(page)};
    c.code = 0;
    c.faddr = 0;
    c.fdata = 0;
    c.nopair = 0;
    c.nocache = 0;
    c.kind = kind;
    c.ring = (kind == OPK_PROGRAM) ? RING_HOST_WR : RING_HOST_RD;
    fill_plan(c);
    c.stg_err_at = -1;
    c.n_rr = 0;
    c.abort_dly = -1;
    return c;
  endfunction

  virtual function bnf_sched_cmd gen_cmd(int t);
    bnf_sched_cmd c;
    if (mode == 0) return super.gen_cmd(t);
    if (mode == 1) begin
      c = dir_cmd(t, (dstep == 0) ? OPK_PROGRAM : OPK_READ, 7, 3);
      c.stg_start = 600;
      c.abort_dly = (dstep == 1) ? 40 : -1;
    end else begin
      // 0: a read of block 9 that keeps the die busy while the others queue; 1 P, 2 S, 3 W,
      // 4 T, 5 U to block 8. S is aborted while P is on the die (P starts after the first
      // read's RAR_DUR cycles and runs RAR_DUR cycles).
      case (dstep)
        0: c = dir_cmd(t, OPK_READ, 9, 0);
        3: c = dir_cmd(t, OPK_PROGRAM, 8, 3);
        default: c = dir_cmd(t, OPK_READ, 8, dstep);
      endcase
      c.stg_start = 20;
      if (dstep == 2) c.abort_dly = RAR_DUR + RAR_DUR / 2;
    end
    dstep++;
    return c;
  endfunction

  virtual task body(output bit ok);
    run_phase(ok);
    if (!ok) return;
    if (model.n_pred < 30 || model.max_chain < 3) begin
      fail_reason = $sformatf("random phase: %0d commands waited, longest chain %0d", model.n_pred,
                              model.max_chain);
      ok = 1'b0;
      return;
    end
    $display("%s: random phase passed at cycle %0d; directed chain with an abort", name, cycle);
    mode = 1;
    dstep = 0;
    kn.n_cmds = 3;
    kn.abort_pct = 0;
    kn.offline_pm = 0;
    run_phase(ok);
    if (!ok) return;
    $display("%s: directed phase passed at cycle %0d; reads after reads", name, cycle);
    mode = 2;
    dstep = 0;
    kn.n_cmds = 6;
    kn.cmd_pct = 100;
    kn.stg_err_pct = 0;
    kn.fail_pct = 0;
    kn.dur_min = RAR_DUR;
    kn.dur_max = RAR_DUR;
    model.n_rar_issue = 0;
    model.n_leave_early = 0;
    run_phase(ok);
  endtask

  virtual function string check_end();
    if (model.n_leave_abort < 1) return "no aborted command left its queue";
    // S released by P's issue and U by T's issue; S left while P was on the die
    if (model.n_rar_issue < 2)
      return $sformatf(
          "%0d reads released at their predecessor's issue, expected 2", model.n_rar_issue
      );
    if (model.n_leave_early < 1) return "the aborted read did not leave while its predecessor ran";
    return "";
  endfunction
endclass
