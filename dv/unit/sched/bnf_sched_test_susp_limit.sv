// bnf_sched_test_susp_limit: the suspend limits. Phase one with cfg_susp_reads = 2 and many
// reads queued per die: suspends end by the read count (the model fails a third read in one
// suspend). Phase two with cfg_susp_reads = 255 and cfg_susp_time = 1 (64 cycles) and long
// reads: suspends end by time. In both the model checks that the die is resumed within its
// bound once a limit is reached, and that reads then wait for the operation's done.
class bnf_sched_test_susp_limit extends bnf_sched_test_susp;
  int n_count_phase1;
  int n_resume_phase1;

  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    super.configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 800 : 400;
    kn.w_hrd = 55;
    kn.w_brd = 20;
    kn.w_wr = 15;
    kn.w_er = 10;
    kn.w_maint = 0;
    kn.sp_reads = 2;
  endfunction

  virtual task body(output bit ok);
    run_phase(ok);
    if (!ok) return;
    n_count_phase1 = model.n_susp_by_count;
    n_resume_phase1 = model.n_resume;
    kn.sp_reads = 255;
    kn.sp_time = 1;
    kn.dur_min = 40;
    kn.dur_max = 150;
    vif.cfg_susp_reads = 8'(kn.sp_reads);
    vif.cfg_susp_time = 16'(kn.sp_time);
    model.sp_cfg(1'b1, kn.sp_reads, kn.sp_time);
    run_phase(ok);
  endtask

  virtual function string check_end();
    string why;
    why = super.check_end();
    if (why != "") return why;
    $display("%s: phase 1: %0d of %0d resumes after the read limit; phase 2: %0d resumes", name,
             n_count_phase1, n_resume_phase1, model.n_resume - n_resume_phase1);
    if (n_count_phase1 == 0) return "no resume by the read count";
    if (model.n_resume - n_resume_phase1 == 0) return "no resume in the time-limit phase";
    if (model.n_susp_by_count != n_count_phase1) return "a resume by count in the time phase";
    return "";
  endfunction
endclass
