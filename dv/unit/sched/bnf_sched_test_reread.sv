// bnf_sched_test_reread: re-read entries (Entries; rules 1, 7, 8, 9). Most reads get one to
// three re-reads with random offset sets, some soft; the recovery controller offers them
// faster than the dies serve them, so the free list runs empty and rc_rd_ready must hold off;
// some re-reads end with a failure status (drop report after the done), some are aborted with
// their tag while queued (drop report when they leave). Each re-read must go to the die with
// its own codeword, offset set, read count and context, in the class of its command's read.
class bnf_sched_test_reread extends bnf_sched_test_base;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 600 : 300;
    kn.cmd_pct = 50;
    kn.n_blocks = 4096;
    kn.die_hi = (NDIE > 8) ? 3 : NDIE - 1;
    kn.w_hrd = 50;
    kn.w_brd = 30;
    kn.w_wr = 10;
    kn.w_er = 5;
    kn.w_maint = 5;
    kn.rr_pct = 90;
    kn.rr_max = (NRR > 4) ? 6 : 3;
    kn.rr_gap_max = 10;
    kn.rr_soft_pct = 40;
    kn.fail_pct = 25;
    kn.abort_pct = 10;
    kn.abort_dly_max = 400;
    kn.abort_rr_pct = 10;
    kn.dur_min = 40;
    kn.dur_max = 160;
    kn.drop_ready_pct = 50;
  endfunction

  virtual function string check_end();
    if (model.n_rr_ops < 50) return $sformatf("only %0d re-read ops", model.n_rr_ops);
    if (model.n_soft_ops < 5) return $sformatf("only %0d soft re-reads", model.n_soft_ops);
    if (model.max_rr_used < NRR)
      return $sformatf("re-read entries never all in use (%0d of %0d)", model.max_rr_used, NRR);
    if (rc.n_holdoff < 1) return "no re-read request was held off";
    if (model.n_drop_done < 5) return $sformatf("only %0d drops after a done", model.n_drop_done);
    if (model.n_drop_leave < 1) return "no re-read left with a drop report";
    return "";
  endfunction
endclass
