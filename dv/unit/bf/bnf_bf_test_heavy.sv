// bf_heavy: uncorrectable patterns on every resident code: ten times the specification's
// bit-flip error count and more, so the model fails; the unit must report the model's result
// and leave the slot untouched. A few correctable jobs in between keep the write-back path busy.
class bnf_bf_test_heavy extends bnf_bf_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_heavy", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    c = k % NUM_CODES;
    if (k % 5 == 4) begin
      kind = "sparse";
      nerr = $urandom_range(bf_errors(c), 1);
    end else begin
      kind = "heavy";
      nerr = $urandom_range(40 * bf_errors(c), 10 * bf_errors(c));
    end
  endfunction

  virtual task body();
    set_stalls(20, 6);
    start();
    if (n_fail != 0) return;
    run_jobs(5 * NUM_CODES);
    report();
    n_checks++;
    if (n_not_ok == 0) fail("no job failed in the model: the test did not exercise failure");
  endtask
endclass
