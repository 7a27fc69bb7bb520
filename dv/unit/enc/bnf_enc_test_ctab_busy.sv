// enc_ctab_busy: the code-table port while the encoder uses a code. A job on code 0 runs under
// heavy stalls; through the register file, writes to code 0 (a column entry, the header) must be
// refused with PSLVERR and ERR_STATUS[9] and must not reach the encoder's table, while the last
// code is loaded again through CTAB_DATA (accepted). The job must encode correctly. Once the
// encoder is idle, code 0 is loaded again through the register file (accepted), and jobs on every
// code must encode correctly.
class bnf_enc_test_ctab_busy extends bnf_enc_test_base;
  int phase;

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if done_vif);
    super.new("enc_ctab_busy", ctl, ctab_vif, buf_vif, job_vif, done_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output int pattern);
    c = (phase == 0) ? 0 : int'(k % NUM_CODES);
    pattern = 0;
  endfunction

  virtual task body();
    set_stalls(30, 8);
    start();
    if (n_fail != 0) return;
    phase = 0;
    ctab_busy_sequence(0, NUM_CODES - 1);
    if (n_fail != 0) return;
    ctab_load_apb(0);
    phase  = 1;
    window = 4;
    run_jobs(2 * NUM_CODES);
  endtask
endclass
