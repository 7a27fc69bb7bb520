// ms_stress: long stalls: job gaps, LLR valid gaps, result ready and write ready stall in 60% of
// the cycles in bursts of up to 40 cycles; hard and soft jobs on every resident code, six jobs
// queued, so that a finished context waits for the write-back engine or the result register
// while the other one loads or decodes. Every result and write-back must match the model.
class bnf_ms_test_stress extends bnf_ms_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_stress", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    c = (k < NUM_CODES) ? int'(k) : $urandom_range(NUM_CODES - 1);
    kind = "stress";
    is_soft = (k % 3 == 1);
    chan.sigma = 0.38;
    nerr = $urandom_range(ms_errors(c), 0);
  endfunction

  virtual task body();
    set_stalls(60, 40);
    // the code-table broadcast has no ready: gaps between its writes only slow the loads
    loader.gap.set(20, 4);
    window = 6;
    start();
    if (n_fail != 0) return;
    run_jobs(4 * NUM_CODES);
    report();
  endtask
endclass
