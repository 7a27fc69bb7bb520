// ms_back_to_back: back-to-back loads with no gaps anywhere: job valid as soon as the previous
// job is accepted, LLR beats on every cycle, result and write ready always high; a mix of hard
// and soft jobs on every resident code, six jobs outstanding.
class bnf_ms_test_back_to_back extends bnf_ms_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_back_to_back", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    c = (k < NUM_CODES) ? k : $urandom_range(NUM_CODES - 1);
    kind = "back-to-back";
    is_soft = (k % 3 == 2);
    chan.sigma = 0.38;
    nerr = $urandom_range(ms_errors(c), 0);
  endfunction

  virtual task body();
    set_stalls(0, 1);
    window = 6;
    start();
    if (n_fail != 0) return;
    run_jobs(8 * NUM_CODES);
    report();
    n_checks++;
    if (max_inflight < 2) fail("never two jobs in flight");
  endtask
endclass
