// ms_settings: the min-sum registers. Three phases with a random offset (0 to 7), hard
// magnitude (1 to 127), soft magnitudes (ascending, 1 to 127) and iteration limit (2 to 30),
// changed while the unit is idle; hard and soft jobs on every resident code with random
// stalls. The unit must match the model's ok, iter and write-back in every phase.
class bnf_ms_test_settings extends bnf_ms_test_base;
  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_settings", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    c = k % NUM_CODES;
    kind = $sformatf(
        "offset %0d hard %0d soft %0d/%0d/%0d/%0d limit %0d",
        set.ms_offset,
        set.ms_hard_mag,
        set.ms_soft_mag[0],
        set.ms_soft_mag[1],
        set.ms_soft_mag[2],
        set.ms_soft_mag[3],
        set.ms_max_iter
    );
    is_soft = (k % 2 == 1);
    chan.sigma = 0.38;
    nerr = $urandom_range(ms_errors(c), 1);
  endfunction

  function void random_settings();
    set.ms_offset = $urandom_range(7);
    set.ms_hard_mag = $urandom_range(127, 1);
    set.ms_soft_mag[0] = $urandom_range(20, 1);
    for (int i = 1; i < 4; i++) set.ms_soft_mag[i] = set.ms_soft_mag[i-1] + $urandom_range(35);
    set.ms_max_iter = $urandom_range(30, 2);
  endfunction

  virtual task body();
    set_stalls(10, 4);
    random_settings();
    start();
    if (n_fail != 0) return;
    for (int phase = 0; phase < 3 && n_fail == 0; phase++) begin
      if (phase != 0) begin
        random_settings();
        apply_settings();
      end
      run_jobs(2 * NUM_CODES);
    end
    report();
  endtask
endclass
