// enc_reset: reset under traffic. After a first round of jobs on every code, the encoder is
// reset three times while jobs are in flight (at a random point of the job), under random
// stalls; the code table is loaded again after each reset, the jobs in flight are dropped, and
// a later write to their slots or a done for them is an error. Then jobs on every code must
// encode correctly again.
class bnf_enc_test_reset extends bnf_enc_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if done_vif);
    super.new("enc_reset", ctl, ctab_vif, buf_vif, job_vif, done_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output int pattern);
    c = $urandom_range(NUM_CODES - 1);
    pattern = 0;
  endfunction

  virtual task body();
    set_stalls(15, 4);
    start();
    if (n_fail != 0) return;
    run_jobs(NUM_CODES);
    for (int r = 0; r < 3 && n_fail == 0; r++) reset_under_traffic(400);
    run_jobs(3 * NUM_CODES);
    $display("INFO: %s: %0d jobs checked, %0d dropped by resets", name, n_checked - n_dropped,
             n_dropped);
  endtask
endclass
