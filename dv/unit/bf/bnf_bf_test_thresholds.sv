// bf_thresholds: the threshold table. Three phases with random syndrome-weight bounds
// (W0 > W1 > W2) and thresholds T0 >= T1 >= T2 >= T3 from 1 to 4, changed while the unit is
// idle; sparse errors up to twice the specification's bit-flip error count on every resident
// code, random stalls. The unit must match the model's ok, iter, flips and write-back in every
// phase.
class bnf_bf_test_thresholds extends bnf_bf_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_thresholds", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    c = k % NUM_CODES;
    kind = $sformatf(
        "W %0d/%0d/%0d T %0d/%0d/%0d/%0d",
        set.bf_thr_w[0],
        set.bf_thr_w[1],
        set.bf_thr_w[2],
        set.bf_thr_t[0],
        set.bf_thr_t[1],
        set.bf_thr_t[2],
        set.bf_thr_t[3]
    );
    nerr = $urandom_range(2 * bf_errors(c), 1);
  endfunction

  function void random_table();
    set.bf_thr_w[2] = $urandom_range(40, 1);
    set.bf_thr_w[1] = set.bf_thr_w[2] + $urandom_range(60, 1);
    set.bf_thr_w[0] = set.bf_thr_w[1] + $urandom_range(200, 1);
    // thresholds from 1 to 4, not rising as the weight falls (a useful table)
    set.bf_thr_t[0] = $urandom_range(4, 3);
    for (int i = 1; i < 4; i++) set.bf_thr_t[i] = $urandom_range(set.bf_thr_t[i-1], 1);
  endfunction

  virtual task body();
    set_stalls(10, 4);
    random_table();
    start();
    if (n_fail != 0) return;
    for (int phase = 0; phase < 3 && n_fail == 0; phase++) begin
      if (phase != 0) begin
        random_table();
        apply_settings();
      end
      run_jobs(2 * NUM_CODES);
    end
    report();
  endtask
endclass
