// bf_flips_saturate: the flip count saturates at 65,535 ("LDPC codec: formats and algorithms",
// "Bit-flip decoding"). Every threshold is 1 (a bit with one unsatisfied check flips), the
// iteration limit is 8 and each codeword carries a sixth of its bits in error, so the decodes
// oscillate and flip tens of thousands of bits before the limit; two jobs per resident code. The
// unit must match the model's ok, iter and flips, and at least one job per code must reach the
// saturated count in the model.
class bnf_bf_test_flips_saturate extends bnf_bf_test_base;
  localparam int unsigned FLIPS_MAX = 65535;

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_flips_saturate", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    c = int'((k / 2) % NUM_CODES);
    kind = "oscillating";
    nerr = codes.cw_bits(c) / 6;
  endfunction

  virtual task body();
    int unsigned n_sat[NUM_CODES];
    for (int c = 0; c < NUM_CODES; c++) n_sat[c] = 0;
    set_stalls(10, 4);
    set.bf_max_iter = 8;
    set.bf_thr_t = '{1, 1, 1, 1};
    window = 2;
    start();
    if (n_fail != 0) return;
    run_jobs(2 * NUM_CODES);
    foreach (pushed[i]) if (pushed[i].exp_flips == FLIPS_MAX) n_sat[pushed[i].code]++;
    for (int c = 0; c < NUM_CODES; c++) begin
      n_checks++;
      if (n_fail == 0 && n_sat[c] == 0)
        fail($sformatf("code %0d: no job reached %0d flips in the model", c, FLIPS_MAX));
    end
    report();
  endtask
endclass
