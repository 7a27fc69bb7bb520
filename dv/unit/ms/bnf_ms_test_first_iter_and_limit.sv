// ms_first_iter_and_limit: a codeword that converges in its first iteration beside one that
// hits the iteration limit, in both orders, on every resident code, at iteration limits 5 and
// 1 (the unit idle at the change). The first is clean (the model's iter is 1); the second
// carries four times the specification's hard error count (the model fails at the limit;
// redrawn until it does). The two must be in flight together.
class bnf_ms_test_first_iter_and_limit extends bnf_ms_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_first_iter_and_limit", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    int unsigned p = k / 2;
    bit first = ((k % 2) == (p / NUM_CODES) % 2);
    c = p % NUM_CODES;
    is_soft = 1'b0;
    kind = first ? "first-iteration" : "limit";
    nerr = first ? 0 : 4 * ms_errors(c);
  endfunction

  virtual function bnf_tb_job make_job(int unsigned k, int unsigned slot, int unsigned id);
    int c;
    string kind;
    bit is_soft;
    int unsigned nerr;
    int unsigned errors;
    int iter;
    bit ok;
    bit want_first;
    pick(k, c, kind, is_soft, nerr);
    want_first = (nerr == 0);
    for (int tries = 0; tries < 10; tries++) begin
      ok = prepare(c, is_soft, nerr, iter, errors);
      if (want_first ? (ok && iter == 1) : (!ok && iter == int'(set.ms_max_iter))) break;
    end
    n_checks++;
    if (want_first && !(ok && iter == 1))
      fail($sformatf("job %0d: the model did not converge in the first iteration", k));
    if (!want_first && !(!ok && iter == int'(set.ms_max_iter)))
      fail($sformatf("job %0d: no draw hit the iteration limit in the model", k));
    return finish_job(k, slot, id, c, kind, is_soft, errors, ok, iter);
  endfunction

  virtual task body();
    set_stalls(0, 1);
    rmon.stall.set(10, 3);
    mem.wr_stall.set(10, 3);
    window = 2;
    set.ms_max_iter = 5;
    start();
    if (n_fail != 0) return;
    for (int phase = 0; phase < 2 && n_fail == 0; phase++) begin
      if (phase == 1) begin
        set.ms_max_iter = 1;
        apply_settings();
      end
      for (int unsigned p = 0; p < 2 * NUM_CODES && n_fail == 0; p++) begin
        int unsigned base = n_made;
        run_jobs(2);
        n_checks++;
        if (n_fail == 0 && !overlapped(pushed[base], pushed[base+1]))
          fail($sformatf(
               "%s and %s were not in flight together",
               pushed[base].describe(),
               pushed[base+1].describe()
               ));
      end
    end
    report();
  endtask
endclass
