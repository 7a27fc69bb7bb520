// bnf_sched_test_aging: rule 5 aging. Two dies each keep three host reads queued at all times
// (a continuous host-read stream) while programs and erases arrive one at a time, with an age
// limit of AGE units of 64 cycles. Young writes and erases must lose to the reads; once older
// than the limit they must win. Passes when no write or erase waited longer than the bound
// (the age limit, one tick of the age counter, the operation on the die and the pipeline) and
// writes and erases did win over eligible host reads.
class bnf_sched_test_aging extends bnf_sched_test_base;
  localparam int AGE = 3;
  localparam int DUR_MAX = 40;

  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    kn.n_cmds = 3000;
    kn.cmd_pct = 100;
    kn.die_lo = 0;
    kn.die_hi = 1;
    kn.n_blocks = 4096;
    kn.stg_start_max = 2;
    kn.stg_gap_max = 1;
    kn.dur_min = 20;
    kn.dur_max = DUR_MAX;
    kn.op_ready_pct = 80;
    kn.fail_pct = 0;
    kn.age_limit = AGE;
  endfunction

  virtual function bnf_sched_cmd gen_cmd(int t);
    bnf_sched_cmd c;
    int d;
    d = $urandom_range(1);
    c = super.gen_cmd(t);
    c.die = d;
    if (tags.n_live(d, OPK_READ, RING_HOST_RD) < 3) begin
      c.kind = OPK_READ;
      c.ring = RING_HOST_RD;
    end else if (tags.n_live(d, OPK_PROGRAM, -1) < 1) begin
      c.kind = OPK_PROGRAM;
      c.ring = RING_HOST_WR;
    end else if (tags.n_live(d, OPK_ERASE, -1) < 1) begin
      c.kind = OPK_ERASE;
      c.ring = RING_MAINT;
    end else begin
      return null;
    end
    fill_plan(c);
    return c;
  endfunction

  virtual function string check_end();
    longint bound;
    // aged after AGE + 1 ticks at most, then the die's current operation (programs and erases
    // run twice as long in the sequencer model), the other aged class, and the pipeline
    bound = 64 * (AGE + 2) + 2 * (2 * DUR_MAX + 20) + 64;
    $display("MEASURE %s_%s aged_wait_bound %0d cycles", name, CFG_NAME, bound);
    if (model.max_wait[2] > bound || model.max_wait[3] > bound) begin
      return $sformatf(
          "a write waited %0d, an erase %0d cycles (bound %0d)",
          model.max_wait[2],
          model.max_wait[3],
          bound
      );
    end
    if (model.n_aged_win < 10) return $sformatf("only %0d aged wins", model.n_aged_win);
    if (model.max_wait[2] < 64 * (AGE - 1)) return "writes never waited behind reads";
    return "";
  endfunction
endclass
