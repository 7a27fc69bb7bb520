// bf_sparse: sparse errors on every resident code, from one error up to the specification's
// bit-flip error count of the code; random stalls everywhere.
class bnf_bf_test_sparse extends bnf_bf_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_sparse", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    c = k % NUM_CODES;
    kind = "sparse";
    // the first round has one error, the second the full count, then random counts
    if (k < NUM_CODES) nerr = 1;
    else if (k < 2 * NUM_CODES) nerr = bf_errors(c);
    else nerr = $urandom_range(bf_errors(c), 1);
  endfunction

  virtual task body();
    set_stalls(20, 6);
    start();
    if (n_fail != 0) return;
    run_jobs(10 * NUM_CODES);
    report();
    n_checks++;
    if (n_wb == 0) fail("no job had a write-back: the test did not exercise correction");
  endtask
endclass
