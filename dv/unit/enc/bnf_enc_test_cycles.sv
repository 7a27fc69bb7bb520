// enc_cycles: throughput. Back-to-back jobs on code 0 (the rate-0.903 code, the most
// information columns) with no stalls and a two-cycle buffer read latency; the cycles per
// codeword are the done-to-done interval averaged over the jobs after the first. At
// enterprise-8ch the target is at most 330 cycles (the test fails above it); at boot-2ch the
// figure is printed without a target. Every job is still checked against the model.
class bnf_enc_test_cycles extends bnf_enc_test_base;
  localparam int N_JOBS = 12;

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if done_vif);
    super.new("enc_cycles", ctl, ctab_vif, buf_vif, job_vif, done_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output int pattern);
    c = 0;
    pattern = 0;
  endfunction

  virtual task body();
    longint unsigned first;
    longint unsigned last;
    int unsigned cyc;
    set_stalls(0, 1);
    window = 8;
    start();
    if (n_fail != 0) return;
    run_jobs(N_JOBS);
    if (n_fail != 0) return;
    first = rmon.got_cycle[0];
    last  = rmon.got_cycle[N_JOBS-1];
    cyc   = int'((last - first + 64'(N_JOBS - 2)) / 64'(N_JOBS - 1));
`ifdef BNF_CFG_BOOT
    $display("MEASURE enc_cycles_per_cw_boot %0d", cyc);
`else
    $display("MEASURE enc_cycles_per_cw %0d target <= 330", cyc);
    n_checks++;
    if (cyc > 330) fail($sformatf("%0d cycles per codeword, target at most 330", cyc));
`endif
  endtask
endclass
