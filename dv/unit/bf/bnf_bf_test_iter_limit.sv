// bf_iter_limit: iteration-limit hits. cfg_bf_max_iter is 1, then 2, then 3 (the unit is idle
// at each change), with one to three times the specification's bit-flip error count, so that
// many decodes stop at the limit; the unit must match the model's ok, iter and flips.
class bnf_bf_test_iter_limit extends bnf_bf_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_iter_limit", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    c = k % NUM_CODES;
    kind = $sformatf("limit %0d", set.bf_max_iter);
    nerr = $urandom_range(3 * bf_errors(c), bf_errors(c));
  endfunction

  virtual task body();
    set_stalls(10, 4);
    set.bf_max_iter = 1;
    start();
    if (n_fail != 0) return;
    for (int unsigned lim = 1; lim <= 3 && n_fail == 0; lim++) begin
      if (lim != 1) begin
        set.bf_max_iter = lim;
        apply_settings();
      end
      run_jobs(4 * NUM_CODES);
    end
    report();
    n_checks++;
    if (n_limit == 0) fail("no job stopped at the iteration limit in the model");
  endtask
endclass
