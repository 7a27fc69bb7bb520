// bf_clean: clean codewords on every resident code: the model decodes them in 0 iterations with
// no flips, so the unit must report ok, iter 0, flips 0 and write nothing. Random stalls.
class bnf_bf_test_clean extends bnf_bf_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_clean", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    c = k % NUM_CODES;
    kind = "clean";
    nerr = 0;
  endfunction

  virtual task body();
    set_stalls(20, 6);
    start();
    if (n_fail != 0) return;
    run_jobs(6 * NUM_CODES);
    report();
    n_checks++;
    if (n_not_ok != 0 || n_wb != 0) fail("the model did not decode every clean codeword at once");
  endtask
endclass
