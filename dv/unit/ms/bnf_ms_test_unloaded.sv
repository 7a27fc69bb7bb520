// ms_unloaded: a job on a code whose table entry was never loaded (n_b = 0) ends at once with
// ok = 0, iter = 0, takes no LLR stream and writes nothing ("Layered min-sum decoder
// (bnf_ldpc_ms)", "Codeword contexts"). The last code is left out of the initial load. Phase 0:
// jobs on it alone, one at a time, must end within a cycle bound (no hang). Phase 1: jobs on
// it alternate with hard and soft jobs on the loaded codes, two in flight, so that a loaded
// job's LLR stream follows an unloaded job at once; the loaded jobs must match the reference
// model. Phase 2: the code is loaded and jobs on every code must match the model.
class bnf_ms_test_unloaded extends bnf_ms_test_base;
  localparam int UNLOADED_CYCLES = 2000;  // bound for phase 0's jobs
  int cu;
  int phase;
  int unsigned n_unl_jobs;
  bit phase0_done;

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_unloaded", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    if (phase == 0) c = cu;
    else if (phase == 1) c = (k % 2 == 0) ? cu : int'(k % (NUM_CODES - 1));
    else c = int'(k % NUM_CODES);
    kind = "random";
    is_soft = (c != cu || phase == 2) && (k % 4 == 1);
    nerr = $urandom_range(ms_errors(c), 0);
  endfunction

  virtual function bnf_tb_job make_job(int unsigned k, int unsigned slot, int unsigned id);
    bnf_tb_job j = super.make_job(k, slot, id);
    if (!loaded[cu] && j.code == cu) begin
      j.kind = {j.kind, ", code not loaded"};
      j.exp_ok = 1'b0;
      j.exp_iter = 0;
      for (int w = 0; w < WPS; w++) begin
        j.exp[w] = j.orig[w];
        j.exp_wr[w] = 1'b0;
      end
      n_unl_jobs++;
    end
    return j;
  endfunction

  // A job on the unloaded code gets no LLR stream: its codeword number is skipped, so that the
  // next codeword still waits for its own job's acceptance.
  virtual function void on_submit(bnf_tb_job j);
    if (!loaded[cu] && j.code == cu) llr.n_queued++;
    else super.on_submit(j);
  endfunction

  virtual task body();
    int unsigned beats0;
    set_stalls(10, 4);
    cu = NUM_CODES - 1;
    skip_load[cu] = 1'b1;
    start();
    if (n_fail != 0) return;
    // phase 0: only the unloaded code, one job at a time, within a cycle bound
    phase  = 0;
    window = 1;
    beats0 = llr.n_done;
    fork
      begin
        repeat (UNLOADED_CYCLES) @(negedge ctl.clk);
        if (!phase0_done)
          fail($sformatf(
               "jobs on a code that is not loaded still running after %0d cycles", UNLOADED_CYCLES
               ));
      end
    join_none
    run_jobs(3);
    phase0_done = 1'b1;
    n_checks++;
    if (llr.n_done != beats0) fail("an LLR stream was taken for a job on a code not loaded");
    // phase 1: unloaded and loaded codes mixed, two jobs in flight
    phase  = 1;
    window = 2;
    run_jobs(4 * (NUM_CODES - 1) + 4);
    // phase 2: the code loaded, every code decodes as the model does
    load_code(cu);
    phase = 2;
    run_jobs(2 * NUM_CODES);
    report();
    $display("INFO: ms_unloaded: %0d jobs on the code not loaded", n_unl_jobs);
    n_checks++;
    if (n_unl_jobs < 6) fail($sformatf("only %0d jobs ran on the code not loaded", n_unl_jobs));
    if (n_ok == 0) fail("no job succeeded");
  endtask
endclass
