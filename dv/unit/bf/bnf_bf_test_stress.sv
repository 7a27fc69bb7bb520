// bf_stress: long stalls on every port: each handshake stalls in 60% of the cycles in bursts of
// up to 40 cycles (read latency up to 41 cycles), a mix of clean, sparse and heavy codewords on
// every resident code, six jobs queued, so that the write-back FIFO fills, results wait while
// the other buffer ingests, and a clean codeword waits behind a stalled result. Every result and
// write-back must match the model.
class bnf_bf_test_stress extends bnf_bf_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_stress", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    int unsigned r = $urandom_range(9);
    c = (k < NUM_CODES) ? int'(k) : $urandom_range(NUM_CODES - 1);
    if (r < 3) begin
      kind = "clean";
      nerr = 0;
    end else if (r < 9) begin
      kind = "sparse";
      nerr = $urandom_range(bf_errors(c), 1);
    end else begin
      kind = "heavy";
      nerr = 10 * bf_errors(c);
    end
  endfunction

  virtual task body();
    set_stalls(60, 40);
    // the code-table broadcast has no ready: gaps between its writes only slow the loads
    loader.gap.set(20, 4);
    window = 6;
    start();
    if (n_fail != 0) return;
    run_jobs(4 * NUM_CODES);
    report();
  endtask
endclass
