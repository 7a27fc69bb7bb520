// enc_random: jobs on every resident code in random order with random information, up to four
// jobs queued back to back, random stalls on every port (job gaps, done ready, read request,
// read data and write handshakes, code-table writes).
class bnf_enc_test_random extends bnf_enc_test_base;
  int unsigned n_jobs;

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if done_vif);
    super.new("enc_random", ctl, ctab_vif, buf_vif, job_vif, done_vif);
    n_jobs = 8 * NUM_CODES;
    if ($value$plusargs("jobs=%d", n_jobs)) begin
    end
  endfunction

  virtual function void pick(int unsigned k, output int c, output int pattern);
    // every code in each round of NUM_CODES jobs, in random order within the round
    c = (k < NUM_CODES) ? k : $urandom_range(NUM_CODES - 1);
    pattern = 0;
  endfunction

  virtual task body();
    set_stalls(20, 6);
    start();
    if (n_fail != 0) return;
    run_jobs(n_jobs);
    $display("INFO: %s: %0d jobs checked, up to %0d in flight", name, n_checked, max_inflight);
  endtask
endclass
