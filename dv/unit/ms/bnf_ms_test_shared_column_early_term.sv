// ms_shared_column_early_term: consecutive layers that share a block column while the other
// codeword in flight terminates early. Pairs of jobs on every resident code, a clean codeword
// (the model ends it in its first iteration) beside a noisy one (the specification's hard
// error count, or four times it so that it runs to the limit), in both orders, with no job or
// LLR gaps so that both are in flight: once the clean one has terminated, the noisy one's
// layers follow each other with no other codeword between them, and every consecutive pair of
// layers that shares a block column meets the read-after-write hazard. Each pair must have been
// in flight together, the clean one must end first, and every code must have such layer pairs.
class bnf_ms_test_shared_column_early_term extends bnf_ms_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_shared_column_early_term", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  // Job k: pair p = k / 2 on code p % NUM_CODES; the clean one first in even pairs.
  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    int unsigned p = k / 2;
    bit clean = ((k % 2) == (p / NUM_CODES) % 2);
    c = p % NUM_CODES;
    is_soft = 1'b0;
    if (clean) begin
      kind = "clean";
      nerr = 0;
    end else if ((p / (2 * NUM_CODES)) % 2 == 0) begin
      kind = "noisy";
      nerr = ms_errors(c);
    end else begin
      kind = "heavy";
      nerr = 4 * ms_errors(c);
    end
  endfunction

  virtual task body();
    int unsigned n_pairs = 4 * NUM_CODES;
    set_stalls(0, 1);
    rmon.stall.set(10, 3);
    mem.wr_stall.set(10, 3);
    window = 2;
    start();
    if (n_fail != 0) return;
    for (int c = 0; c < NUM_CODES; c++) begin
      n_checks++;
      if (codes.shared_layer_pairs(c) == 0)
        fail($sformatf("code %0d has no consecutive layers that share a block column", c));
    end
    for (int unsigned p = 0; p < n_pairs && n_fail == 0; p++) begin
      bnf_tb_job a;
      bnf_tb_job b;
      run_jobs(2);
      a = pushed[2*p];
      b = pushed[2*p+1];
      n_checks++;
      if (n_fail == 0 && !overlapped(a, b))
        fail($sformatf("%s and %s were not in flight together", a.describe(), b.describe()));
      begin
        bnf_tb_job cl = (a.kind.substr(0, 4) == "clean") ? a : b;
        bnf_tb_job ny = (cl == a) ? b : a;
        n_checks += 2;
        if (n_fail == 0 && cl.exp_iter != 1)
          fail($sformatf("%s: the model took %0d iterations", cl.describe(), cl.exp_iter));
        // the clean codeword must end while the noisy one decodes on, so that the noisy one's
        // layers then follow each other with no other codeword between them
        if (n_fail == 0 && cl.done_cycle >= ny.done_cycle)
          fail($sformatf("%s ended after %s", cl.describe(), ny.describe()));
      end
    end
    report();
  endtask
endclass
