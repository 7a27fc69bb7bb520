// ms_soft: soft jobs on every resident code (three reads of each codeword through the soft
// channel, noise sigma from 0.36 to 0.42, combined by the model's SOFT_LLR table), with a hard
// job in every fourth place, random stalls at input and output.
class bnf_ms_test_soft extends bnf_ms_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_soft", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    c = (k < NUM_CODES) ? k : $urandom_range(NUM_CODES - 1);
    kind = "channel";
    is_soft = (k % 4 != 3);
    chan.sigma = 0.36 + 0.01 * real'($urandom_range(6));
    nerr = $urandom_range(ms_errors(c), 1);
  endfunction

  virtual task body();
    set_stalls(15, 5);
    start();
    if (n_fail != 0) return;
    run_jobs(6 * NUM_CODES);
    report();
    n_checks++;
    if (n_soft == 0 || n_ok == 0) fail("no soft job succeeded in the model");
  endtask
endclass
