// bf_two_in_flight: a random mix of clean, sparse and heavy codewords on every resident code,
// queued back to back with six jobs outstanding and random stalls everywhere; the unit has two
// codeword buffers, so a second job must be accepted while the first decodes (at least two
// jobs accepted and without result at once).
class bnf_bf_test_two_in_flight extends bnf_bf_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_two_in_flight", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    int unsigned r = $urandom_range(9);
    c = (k < NUM_CODES) ? k : $urandom_range(NUM_CODES - 1);
    if (r < 2) begin
      kind = "clean";
      nerr = 0;
    end else if (r < 8) begin
      kind = "sparse";
      nerr = $urandom_range(bf_errors(c), 1);
    end else begin
      kind = "heavy";
      nerr = $urandom_range(20 * bf_errors(c), 5 * bf_errors(c));
    end
  endfunction

  virtual task body();
    set_stalls(15, 4);
    window = 6;
    start();
    if (n_fail != 0) return;
    run_jobs(12 * NUM_CODES);
    report();
    n_checks++;
    if (max_inflight < 2) fail("never two jobs in flight");
  endtask
endclass
