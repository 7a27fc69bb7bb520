// enc_patterns: directed information patterns on every resident code (all zero, all one, a
// single set bit, alternating bits), one job at a time with light stalls.
class bnf_enc_test_patterns extends bnf_enc_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if done_vif);
    super.new("enc_patterns", ctl, ctab_vif, buf_vif, job_vif, done_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output int pattern);
    c = k % NUM_CODES;
    pattern = 1 + (k / NUM_CODES) % 4;
  endfunction

  virtual task body();
    set_stalls(5, 2);
    window = 1;
    start();
    if (n_fail != 0) return;
    run_jobs(4 * NUM_CODES * 2);
  endtask
endclass
