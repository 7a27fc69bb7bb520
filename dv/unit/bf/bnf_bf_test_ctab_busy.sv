// bf_ctab_busy: the code-table port while the bit-flip decoder uses a code. A heavy job on
// code 0 (ten times the specification's error count: it runs to the iteration limit) decodes;
// through the register file, writes to code 0 (a column entry, the header) must be refused with
// PSLVERR and ERR_STATUS[9] and must not reach the decoder's tables, while the last code is
// loaded again through CTAB_DATA (accepted). The job must match the model. Once the decoder is
// idle, code 0 is loaded again through the register file (accepted), and sparse jobs on every
// code must match the model.
class bnf_bf_test_ctab_busy extends bnf_bf_test_base;
  int phase;

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_ctab_busy", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    if (phase == 0) begin
      c = 0;
      kind = "heavy";
      nerr = 10 * bf_errors(c);
    end else begin
      c = int'(k % NUM_CODES);
      kind = "sparse";
      nerr = $urandom_range(bf_errors(c), 1);
    end
  endfunction

  virtual task body();
    set_stalls(20, 6);
    start();
    if (n_fail != 0) return;
    phase = 0;
    ctab_busy_sequence(0, NUM_CODES - 1);
    if (n_fail != 0) return;
    ctab_load_apb(0);
    phase  = 1;
    window = 4;
    run_jobs(2 * NUM_CODES);
    report();
  endtask
endclass
