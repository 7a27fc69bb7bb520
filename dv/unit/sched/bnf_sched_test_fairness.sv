// bnf_sched_test_fairness: rule 6. Every die of the channels used has queued work most of the time;
// sequencer contexts turn busy at random, operation registers are taken with random ready.
// The model checks that no die with a candidate and a free context is passed over more than
// DIES_PER_CH times by its channel, that a channel with such a die never sits idle (beyond the
// channel stage's turn and hold), that each channel holds one operation at a time and that a
// stale candidate (popped head, busy die, busy context) is never issued.
class bnf_sched_test_fairness extends bnf_sched_test_base;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    kn.n_cmds = 1500;
    kn.cmd_pct = 100;
    kn.n_blocks = 4096;
    // enough tags per die that several dies of a channel are eligible at once: two channels
    // (one in boot-2ch, whose 8 tags would otherwise spread over all four dies)
    kn.die_hi = (NUM_TAGS > 16) ? 2 * DIES_PER_CH - 1 : DIES_PER_CH - 1;
    kn.w_hrd = 40;
    kn.w_brd = 20;
    kn.w_wr = 20;
    kn.w_er = 10;
    kn.w_maint = 10;
    kn.stg_start_max = 2;
    kn.stg_gap_max = 1;
    // short operations: dies become free again while their channel serves the others
    kn.dur_min = 1;
    kn.dur_max = 6;
    kn.done_gap_max = 0;
    kn.op_ready_pct = 50;
    kn.spont_pct = 2;
    kn.spont_max = 20;
    kn.ctx_tail_max = 2;
    kn.done_ready_pct = 90;
  endfunction

  virtual function string check_end();
    if (model.n_multi_ready < 50) begin
      return $sformatf("dies of a channel competed in only %0d cycles", model.n_multi_ready);
    end
    if (model.n_ops < kn.n_cmds / 2) return $sformatf("only %0d ops", model.n_ops);
    return "";
  endfunction
endclass
