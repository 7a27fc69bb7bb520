// bnf_sched_test_ordering: rule 5 order on every die. Commands of all classes to distinct
// blocks (no chains), offered faster than the sequencers end their operations, so queues of
// several classes build up on each die: every operation must be its die's candidate (host
// read, then background read, then write, then erase, none aged) and its queue's head (FIFO
// order within a class). Passes when the model saw no error and many picks were contended.
class bnf_sched_test_ordering extends bnf_sched_test_base;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 1200 : 400;
    kn.cmd_pct = 90;
    kn.n_blocks = 4096;
    kn.w_hrd = 35;
    kn.w_brd = 25;
    kn.w_wr = 20;
    kn.w_er = 12;
    kn.w_maint = 8;
    kn.stg_start_max = 4;
    kn.stg_gap_max = 2;
    kn.dur_min = 40;
    kn.dur_max = 200;
    kn.op_ready_pct = 60;
    kn.age_limit = 4000;
  endfunction

  virtual function string check_end();
    if (model.n_contended < 20) return $sformatf("only %0d contended picks", model.n_contended);
    for (int c = 0; c < 4; c++) begin
      if (model.n_ops_cls[c] < 5)
        return $sformatf("only %0d ops of class %0d", model.n_ops_cls[c], c);
    end
    return "";
  endfunction
endclass
