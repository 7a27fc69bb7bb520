// bnf_sched_test_reset: random traffic with three resets in the middle of it (commands queued,
// operations on dies, reports waiting in the output FIFOs). After each reset the unit must
// start empty: no stale report, operation or ready, and the traffic after it must pass every
// check of the model.
class bnf_sched_test_reset extends bnf_sched_test_base;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 1500 : 600;
    kn.cmd_pct = 70;
    kn.n_blocks = 8;
    kn.stg_start_max = 30;
    kn.stg_gap_max = 10;
    kn.stg_err_pct = 3;
    kn.abort_pct = 5;
    kn.rr_pct = 20;
    kn.op_ready_pct = 60;
    kn.done_ready_pct = 50;
    kn.drop_ready_pct = 50;
    kn.resets = 3;
  endfunction

  virtual function string check_end();
    if (model.n_ops < 100) return $sformatf("only %0d ops", model.n_ops);
    return "";
  endfunction
endclass
