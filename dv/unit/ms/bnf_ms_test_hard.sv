// ms_hard: hard jobs on every resident code, from clean codewords up to twice the
// specification's hard min-sum error count (decodes that run to the iteration limit included),
// random magnitude bits in the stream, random stalls at input (job gaps, LLR gaps) and output
// (result ready, write ready).
class bnf_ms_test_hard extends bnf_ms_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_hard", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    c = (k < NUM_CODES) ? k : $urandom_range(NUM_CODES - 1);
    kind = "random";
    is_soft = 1'b0;
    if (k < NUM_CODES) nerr = ms_errors(c);
    else nerr = $urandom_range(2 * ms_errors(c), 0);
  endfunction

  virtual task body();
    set_stalls(15, 5);
    start();
    if (n_fail != 0) return;
    run_jobs(6 * NUM_CODES);
    report();
    n_checks++;
    if (n_ok == 0) fail("no job succeeded in the model");
  endtask
endclass
