// bnf_sched_test_susp: suspend and resume with random traffic. Reads (host, background and
// re-reads) and long programs and erases to a few dies with cfg_susp_en set; the sequencer
// agents hold every suspended operation (no crossing). The ordering model checks the suspend
// rules (Die scheduler page, "Extensions"): a suspend only for a die busy with a program or
// erase not suspended before and with a read queued, and within its latency bound once a read
// is eligible; reads only while suspended, one at a time, at most cfg_susp_reads, host before
// background; a resume at the latest once the read count or the time limit is reached, and no
// read after it before the operation's done; on top of every other rule of the page.
class bnf_sched_test_susp extends bnf_sched_test_base;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 1200 : 500;
    kn.cmd_pct = 50;
    kn.n_blocks = 16;
    kn.die_lo = 0;
    kn.die_hi = (NDIE > 4) ? 3 : NDIE - 1;
    kn.w_hrd = 45;
    kn.w_brd = 20;
    kn.w_wr = 20;
    kn.w_er = 10;
    kn.w_maint = 5;
    kn.rr_pct = 20;
    kn.rr_gap_max = 40;
    kn.dur_min = 5;
    kn.dur_max = 150;
    kn.fail_pct = 5;
    kn.sp_en = 1;
    kn.sp_reads = 8;
    kn.sp_time = 16;  // 1,024 cycles
    kn.sp_cross_pct = 0;
  endfunction

  virtual function string check_end();
    int n_cs_reads;
    n_cs_reads = 0;
    for (int c = 0; c < NUM_CH; c++) n_cs_reads += cs[c].n_sp_reads;
    $display("%s: %0d suspends (%0d held, %0d crossed, %0d late), %0d resumes", name, model.n_susp,
             model.n_susp_held, model.n_susp_cross, model.n_susp_late, model.n_resume);
    $display("%s: %0d reads while suspended (host %0d, background %0d, re-reads %0d), at most %0d",
             name, model.n_susp_rd, model.n_susp_rd_hrd, model.n_susp_rd_brd, model.n_susp_rd_rr,
             model.max_susp_rd);
    if (model.n_susp_held == 0) return "no suspend held an operation";
    if (model.n_resume == 0) return "no resume";
    if (model.n_susp_rd == 0 || n_cs_reads != model.n_susp_rd)
      return $sformatf(
          "%0d reads while suspended (sequencers saw %0d)", model.n_susp_rd, n_cs_reads
      );
    if (model.n_susp_rd_rr == 0) return "no re-read while suspended";
    if (model.n_susp_rd_brd == 0) return "no background read while suspended";
    return "";
  endfunction
endclass
