// bnf_sched_test_random: mixed random traffic on several seeds: every command kind to a few
// blocks per die (chains), slow and failing staging, aborts (some in the cycle of the tag's
// done), re-reads, rare offline dies, random context busy, a short window with scheduling
// disabled, and random backpressure on every port (sd_op, cs_done through the report FIFOs,
// sd_done, sd_rd_drop).
class bnf_sched_test_random extends bnf_sched_test_base;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 1500 : 600;
    kn.cmd_pct = 60;
    kn.n_blocks = 8;
    kn.stg_start_max = 40;
    kn.stg_gap_max = 20;
    kn.stg_err_pct = 5;
    kn.abort_pct = 5;
    kn.abort_done_pct = 20;
    kn.abort_rr_pct = 5;
    kn.rr_pct = 20;
    kn.rr_gap_max = 50;
    kn.offline_pm = 1;
    kn.spont_pct = 1;
    kn.op_ready_pct = 60;
    kn.done_ready_pct = 40;
    kn.drop_ready_pct = 40;
    kn.age_limit = 8;
    disable_at = 3000;
    disable_len = 300;
  endfunction

  virtual function string check_end();
    if (model.n_ops < kn.n_cmds / 3) return $sformatf("only %0d ops", model.n_ops);
    return "";
  endfunction
endclass
