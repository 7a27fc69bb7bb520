// bnf_sched_test_requeue: reads that give their die back (Reads in recovery, requeue; rules 5,
// 9; Interfaces page, the done interface). The sequencer model answers a quarter of the first
// reads with the requeue report, at random times (the scheduler must accept one whatever the
// state of the die's queues). A requeued read must go back to the head of its queue, behind
// the re-reads that lead it, without a completion and without releasing anything; no first read
// of its die is issued while a re-read of the die is queued; it is issued again later and
// completes once; a re-read heading the background-read queue goes before a first read heading
// the host-read queue. Re-reads, aborts and failures run alongside, so
// requeued reads meet re-read heads, leaving heads and insertions into their queue.
class bnf_sched_test_requeue extends bnf_sched_test_base;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 600 : 300;
    kn.cmd_pct = 50;
    kn.n_blocks = 64;
    kn.die_hi = (NDIE > 8) ? 3 : NDIE - 1;
    kn.w_hrd = 45;
    kn.w_brd = 30;
    kn.w_wr = 10;
    kn.w_er = 10;
    kn.w_maint = 5;
    kn.rr_pct = 60;
    kn.rr_max = 3;
    kn.rr_gap_max = 20;
    kn.fail_pct = 10;
    kn.abort_pct = 5;
    kn.abort_dly_max = 400;
    kn.rq_pct = 25;
    kn.dur_min = 20;
    kn.dur_max = 120;
  endfunction

  virtual function string check_end();
    int n_rq;
    n_rq = 0;
    foreach (cs[c]) n_rq += cs[c].n_requeue;
    $display("%s: %0d requeue reports, %0d re-read ops", name, n_rq, model.n_rr_ops);
    if (n_rq < 30) return $sformatf("only %0d requeue reports", n_rq);
    if (model.n_requeue != n_rq)
      return $sformatf("%0d requeue reports sent, %0d seen by the model", n_rq, model.n_requeue);
    if (model.n_rr_ops < 30) return $sformatf("only %0d re-read ops", model.n_rr_ops);
    return "";
  endfunction
endclass
