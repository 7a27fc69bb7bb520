// bnf_sched_test_chains: same-block order (rules 2 and 3). Random phase: commands of every
// class to two blocks of four dies, so most commands wait for a predecessor and chains grow
// to three and more; programs stage slowly; some commands are aborted or fail staging inside a
// chain and some dies go offline. Directed phase, last: a program whose staging is late, then
// a host read of the same block that is aborted while it waits, then a host read of the same
// block; the second read must not reach the die before the program (the requirements: commands
// to the same block keep submission order).
class bnf_sched_test_chains extends bnf_sched_test_base;
  bit directed;
  int dstep;

  function new(string name, sched_vif_t vif);
    super.new(name, vif);
    directed = 1'b0;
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

  virtual function bnf_sched_cmd gen_cmd(int t);
    bnf_sched_cmd c;
    if (!directed) return super.gen_cmd(t);
    // the directed chain goes to the highest die, which the random phase did not use
    c = new();
    c.tag = t;
    c.die = NDIE - 1;
    c.row = {12'd7, 8'd3};
    c.code = 0;
    c.faddr = 0;
    c.fdata = 0;
    c.nopair = 0;
    c.nocache = 0;
    c.kind = (dstep == 0) ? OPK_PROGRAM : OPK_READ;
    c.ring = (dstep == 0) ? RING_HOST_WR : RING_HOST_RD;
    fill_plan(c);
    c.stg_err_at = -1;
    c.n_rr = 0;
    c.stg_start = 600;
    c.abort_dly = (dstep == 1) ? 40 : -1;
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
    directed = 1'b1;
    kn.n_cmds = 3;
    kn.abort_pct = 0;
    kn.offline_pm = 0;
    run_phase(ok);
  endtask

  virtual function string check_end();
    if (model.n_leave_abort < 1) return "no aborted command left its queue";
    return "";
  endfunction
endclass
