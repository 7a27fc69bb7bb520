// bf_unloaded: a job for a code that is not loaded reads nothing and ends with ok = 0, iter = 0,
// flips = 0 ("Bit-flip decoder (bnf_ldpc_bf)", "Error behaviour"). The last code is left out of the
// initial load: jobs on it must give that result with no read request and no write, jobs on the
// loaded codes must match the model in between, and once the code is loaded its jobs must match the
// model.
class bnf_bf_test_unloaded extends bnf_bf_test_base;
  int phase;

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_unloaded", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    c = (phase == 1) ? int'(k % (NUM_CODES - 1)) : NUM_CODES - 1;
    kind = "sparse";
    nerr = $urandom_range(bf_errors(c), 1);
  endfunction

  virtual task body();
    int unsigned rreq0;
    set_stalls(10, 3);
    window = 1;
    skip_load[NUM_CODES-1] = 1'b1;
    start();
    if (n_fail != 0) return;
    phase = 0;
    rreq0 = mem.n_rreq;
    run_jobs(3);
    n_checks++;
    if (mem.n_rreq != rreq0) fail("read requests for jobs on a code that is not loaded");
    phase = 1;
    run_jobs(NUM_CODES - 1);
    load_code(NUM_CODES - 1);
    phase = 2;
    run_jobs(2);
    report();
  endtask
endclass
