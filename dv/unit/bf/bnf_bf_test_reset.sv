// bf_reset: reset under traffic. After a first round of jobs on every code, the decoder is
// reset three times while jobs are in flight (a random point of ingest, decode or write-back),
// under random stalls; the code table is loaded again after each reset, the jobs in flight are
// dropped, and a later write to their slots or a result for them is an error. Then sparse and
// heavy jobs on every code must match the model again.
class bnf_bf_test_reset extends bnf_bf_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_reset", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    c = $urandom_range(NUM_CODES - 1);
    kind = "sparse";
    nerr = $urandom_range(bf_errors(c), 1);
    if (k % 4 == 3) begin
      kind = "heavy";
      nerr = 10 * bf_errors(c);
    end
  endfunction

  virtual task body();
    set_stalls(15, 4);
    start();
    if (n_fail != 0) return;
    run_jobs(NUM_CODES);
    for (int r = 0; r < 3 && n_fail == 0; r++) reset_under_traffic(2000);
    run_jobs(3 * NUM_CODES);
    report();
  endtask
endclass
