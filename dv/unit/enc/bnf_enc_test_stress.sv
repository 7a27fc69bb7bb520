// enc_stress: long stalls on every port: each handshake stalls in 60% of the cycles in bursts
// of up to 40 cycles (read latency up to 41 cycles), random information on every resident code,
// up to four jobs queued. The encoder must only wait: every job must encode correctly.
class bnf_enc_test_stress extends bnf_enc_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if done_vif);
    super.new("enc_stress", ctl, ctab_vif, buf_vif, job_vif, done_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output int pattern);
    c = (k < NUM_CODES) ? int'(k) : $urandom_range(NUM_CODES - 1);
    pattern = 0;
  endfunction

  virtual task body();
    set_stalls(60, 40);
    // the code-table broadcast has no ready: gaps between its writes only slow the loads
    loader.gap.set(20, 4);
    start();
    if (n_fail != 0) return;
    run_jobs(2 * NUM_CODES);
    $display("INFO: %s: %0d jobs checked, up to %0d in flight", name, n_checked, max_inflight);
  endtask
endclass
