// bnf_ldpc_ms_smoke_tb: top of the min-sum smoke test (ms_smoke_test), with the bound
// checkers compiled in and a cycle watchdog. Prints one TEST PASSED / TEST FAILED line. The
// combiner's pair record comes from this top's copy of each code's n_b (header word 0 as last
// broadcast, zero after reset), always held, as the combiner would hold it for every job.
`timescale 1ns / 1ps
module bnf_ldpc_ms_smoke_tb;
  import ms_smoke_cfg_pkg::*;
  import ms_smoke_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3000000;

  logic clk;
  string name;
  longint cycles;
  ms_smoke_test test;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bnf_ms_smoke_if vif (.clk(clk));

  logic [9:0] tb_n_b[NUM_CODES];
  always_ff @(posedge clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      for (int c = 0; c < NUM_CODES; c++) tb_n_b[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CODES; c++)
      if (vif.ctab_wr_valid && vif.ctab_wr_addr == '0 && int'(vif.ctab_wr_code) == c)
        tb_n_b[c] <= vif.ctab_wr_data[25:16];
    end
  end

  bnf_ldpc_ms #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BR_MAX   (BR_MAX),
      .NUM_CODES(NUM_CODES),
      .AXI_DW   (AXI_DW),
      .CPC      (CPC),
      .BUF_SLOTS(BUF_SLOTS)
  ) dut (
      .clk             (clk),
      .rst_n           (vif.rst_n),
      .ctab_wr_valid   (vif.ctab_wr_valid),
      .ctab_wr_code    (vif.ctab_wr_code),
      .ctab_wr_addr    (vif.ctab_wr_addr),
      .ctab_wr_data    (vif.ctab_wr_data),
      .ctab_hold       ('0),
      .ms_code_busy    (vif.ms_code_busy),
      .ms_code_reject  (),
      .ms_job_valid    (vif.ms_job_valid),
      .ms_job_ready    (vif.ms_job_ready),
      .ms_job_soft     (vif.ms_job_soft),
      .ms_job_wb_slot  (vif.ms_job_wb_slot),
      .ms_job_code     (vif.ms_job_code),
      .ms_job_ctx      (vif.ms_job_ctx),
      .sc_pair_valid   (1'b1),
      .sc_pair_n_b     (tb_n_b[int'(vif.ms_job_code)%NUM_CODES]),
      .ms_pair_take    (),
      .ms_abort_map    ({BUF_SLOTS{1'b0}}),
      .sc_llr_valid    (vif.sc_llr_valid),
      .sc_llr_ready    (vif.sc_llr_ready),
      .sc_llr_data     (vif.sc_llr_data),
      .sc_llr_last     (vif.sc_llr_last),
      .ms_res_valid    (vif.ms_res_valid),
      .ms_res_ready    (vif.ms_res_ready),
      .ms_res_ctx      (vif.ms_res_ctx),
      .ms_res_ok       (vif.ms_res_ok),
      .ms_res_iter     (vif.ms_res_iter),
      .ms_res_abort    (),
      .ms_res_lim      (),
      .ms_wr_valid     (vif.ms_wr_valid),
      .ms_wr_ready     (vif.ms_wr_ready),
      .ms_wr_slot      (vif.ms_wr_slot),
      .ms_wr_word      (vif.ms_wr_word),
      .ms_wr_data      (vif.ms_wr_data),
      .cfg_ms_max_iter (vif.cfg_ms_max_iter),
      .cfg_ms_offset   (vif.cfg_ms_offset),
      .cfg_ms_hard_mag (vif.cfg_ms_hard_mag),
      .cfg_ms_soft_mag (vif.cfg_ms_soft_mag),
      .perf_clear      (vif.perf_clear),
      .ms_edges_used   (vif.ms_edges_used),
      .ms_edges_offered(vif.ms_edges_offered)
  );

  // Decoding flags of the two contexts, for the measurement window only.
  assign vif.dbg_decoding = dut.u_ctx.cx_run;
  assign vif.dbg_i1_v = dut.u_issue.i1_v;
  assign vif.dbg_i1_go = dut.u_issue.i1_go;

  initial begin
    if (!$value$plusargs("name=%s", name)) name = {"ms_smoke_", CFG_NAME};
    test = new(vif);
    test.run();
    if (bnf_chk_pkg::chk_errors != 0) begin
      $display("TEST FAILED: %s: %s", name, bnf_chk_pkg::chk_first_msg);
      $fatal(1);
    end else if (test.fail_reason != "") begin
      $display("TEST FAILED: %s: %s", name, test.fail_reason);
      $fatal(1);
    end else begin
      $display("TEST PASSED: %s", name);
      $finish;
    end
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: %s: watchdog expired after %0d cycles", name, cycles);
      $fatal(1);
    end
  end

  initial cycles = 0;
endmodule
