// bnf_sched_test_staging: rules 3, 4 and 7 for programs. Mostly programs, staged slowly in a
// random codeword order from slots of the buffer pool; some fail staging (err = 1 after some
// codewords) and some are aborted while they stage. Few tags, so tags are reused soon after. A
// program must be issued only once all its own codewords are staged, with the slot of each
// codeword; a failed one must leave with HOST_RD_ERR (ABORTED when it was also aborted) without
// an operation and without freeing slots; an aborted one must wait until its staging settles and
// then give every staged slot back on sd_free_* exactly once.
class bnf_sched_test_staging extends bnf_sched_test_base;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    kn.n_cmds = 400;
    kn.cmd_pct = 80;
    kn.max_tags = (NUM_TAGS > 8) ? 6 : 4;
    kn.n_blocks = 4096;
    kn.w_hrd = 20;
    kn.w_brd = 5;
    kn.w_wr = 65;
    kn.w_er = 5;
    kn.w_maint = 5;
    kn.stg_start_max = 100;
    kn.stg_gap_max = 40;
    kn.stg_err_pct = 15;
    kn.abort_pct = 20;
    kn.abort_dly_max = 150;
    kn.dur_min = 10;
    kn.dur_max = 60;
    cw_per_page = 8;
  endfunction

  virtual function string check_end();
    if (model.n_leave_stg < 3) return $sformatf("only %0d staging-error leaves", model.n_leave_stg);
    if (model.n_leave_abort < 3) return $sformatf("only %0d aborted leaves", model.n_leave_abort);
    if (model.n_free < 8) return $sformatf("only %0d slots came back on sd_free", model.n_free);
    if (model.n_ops_cls[2] < 50) return $sformatf("only %0d programs issued", model.n_ops_cls[2]);
    return "";
  endfunction
endclass
