// encbf_smoke_tb: top of the encoder and bit-flip decoder smoke test. One build per
// configuration (BNF_CFG_BOOT selects boot-2ch); the DUTs are connected by name to the smoke
// test's interfaces; a cycle watchdog fails a hang.
module encbf_smoke_tb;
  timeunit 1ns; timeprecision 1ps;
  import encbf_smoke_cfg_pkg::*;
  import encbf_smoke_pkg::*;

  localparam longint unsigned WATCHDOG = 4_000_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  encbf_ctl_if ctl (.clk(clk));
  encbf_buf_if enc_bif (.clk(clk));
  encbf_buf_if bf_bif (.clk(clk));

  bnf_ldpc_enc #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BR_MAX   (BR_MAX),
      .NUM_CODES(NUM_CODES),
      .AXI_DW   (AXI_DW),
      .CPC      (CPC),
      .BUF_SLOTS(BUF_SLOTS),
      .NUM_TAGS (NUM_TAGS)
  ) u_enc (
      .clk           (clk),
      .rst_n         (ctl.rst_n),
      .ctab_wr_valid (ctl.ctab_wr_valid),
      .ctab_wr_code  (ctl.ctab_wr_code),
      .ctab_wr_addr  (ctl.ctab_wr_addr),
      .ctab_wr_data  (ctl.ctab_wr_data),
      .ctab_hold     ('0),
      .enc_code_busy (ctl.enc_code_busy),
      .enc_job_valid (ctl.enc_job_valid),
      .enc_job_ready (ctl.enc_job_ready),
      .enc_job_slot  (ctl.enc_job_slot),
      .enc_job_code  (ctl.enc_job_code),
      .enc_job_tag   (ctl.enc_job_tag),
      .enc_done_valid(ctl.enc_done_valid),
      .enc_done_ready(ctl.enc_done_ready),
      .enc_done_slot (ctl.enc_done_slot),
      .enc_done_tag  (ctl.enc_done_tag),
      .enc_rreq_valid(enc_bif.rreq_valid),
      .enc_rreq_ready(enc_bif.rreq_ready),
      .enc_rreq_slot (enc_bif.rreq_slot),
      .enc_rreq_word (enc_bif.rreq_word),
      .enc_rreq_len  (enc_bif.rreq_len),
      .enc_rdat_valid(enc_bif.rdat_valid),
      .enc_rdat_ready(enc_bif.rdat_ready),
      .enc_rdat_data (enc_bif.rdat_data),
      .enc_rdat_last (enc_bif.rdat_last),
      .enc_wr_valid  (enc_bif.wr_valid),
      .enc_wr_ready  (enc_bif.wr_ready),
      .enc_wr_slot   (enc_bif.wr_slot),
      .enc_wr_word   (enc_bif.wr_word),
      .enc_wr_data   (enc_bif.wr_data)
  );

  // No job of the smoke test is aborted: the abort map is zero and no result may carry abort.
  logic bf_res_abort;
  always @(posedge clk) begin
    if (ctl.rst_n && ctl.bf_res_valid && bf_res_abort) begin
      $display("TEST FAILED: encbf_smoke: a result with abort and no abort asked for");
      $fatal(1, "unexpected abort result");
    end
  end

  bnf_ldpc_bf #(
      .Z_MAX         (Z_MAX),
      .BC_MAX        (BC_MAX),
      .BR_MAX        (BR_MAX),
      .NUM_CODES     (NUM_CODES),
      .AXI_DW        (AXI_DW),
      .BF_COL_PER_CYC(BF_COL_PER_CYC),
      .BUF_SLOTS     (BUF_SLOTS)
  ) u_bf (
      .clk            (clk),
      .rst_n          (ctl.rst_n),
      .ctab_wr_valid  (ctl.ctab_wr_valid),
      .ctab_wr_code   (ctl.ctab_wr_code),
      .ctab_wr_addr   (ctl.ctab_wr_addr),
      .ctab_wr_data   (ctl.ctab_wr_data),
      .ctab_hold      ('0),
      .bf_code_busy   (ctl.bf_code_busy),
      .cfg_bf_max_iter(ctl.cfg_bf_max_iter),
      .cfg_bf_thr_w   (ctl.cfg_bf_thr_w),
      .cfg_bf_thr_t   (ctl.cfg_bf_thr_t),
      .bf_job_valid   (ctl.bf_job_valid),
      .bf_job_ready   (ctl.bf_job_ready),
      .bf_job_slot    (ctl.bf_job_slot),
      .bf_job_code    (ctl.bf_job_code),
      .bf_job_ctx     (ctl.bf_job_ctx),
      .bf_abort_map   ({BUF_SLOTS{1'b0}}),
      .bf_res_valid   (ctl.bf_res_valid),
      .bf_res_ready   (ctl.bf_res_ready),
      .bf_res_ctx     (ctl.bf_res_ctx),
      .bf_res_ok      (ctl.bf_res_ok),
      .bf_res_abort   (bf_res_abort),
      .bf_res_iter    (ctl.bf_res_iter),
      .bf_res_flips   (ctl.bf_res_flips),
      .bf_rreq_valid  (bf_bif.rreq_valid),
      .bf_rreq_ready  (bf_bif.rreq_ready),
      .bf_rreq_slot   (bf_bif.rreq_slot),
      .bf_rreq_word   (bf_bif.rreq_word),
      .bf_rreq_len    (bf_bif.rreq_len),
      .bf_rdat_valid  (bf_bif.rdat_valid),
      .bf_rdat_ready  (bf_bif.rdat_ready),
      .bf_rdat_data   (bf_bif.rdat_data),
      .bf_rdat_last   (bf_bif.rdat_last),
      .bf_wr_valid    (bf_bif.wr_valid),
      .bf_wr_ready    (bf_bif.wr_ready),
      .bf_wr_slot     (bf_bif.wr_slot),
      .bf_wr_word     (bf_bif.wr_word),
      .bf_wr_data     (bf_bif.wr_data)
  );

  always @(posedge clk) begin
    ctl.cycle <= ctl.cycle + 1;
    if (ctl.cycle == WATCHDOG) begin
      $display("TEST FAILED: encbf_smoke_%s: watchdog at cycle %0d", CFG_NAME, ctl.cycle);
      $fatal(1);
    end
  end

  initial begin
    encbf_smoke_test t;
    static string name = {"encbf_smoke_", CFG_NAME};
    ctl.cycle = 0;
    ctl.rst_n = 1'b0;
    t = new(ctl, enc_bif, bf_bif);
    fork
      t.run();
      begin
        repeat (5) @(posedge clk);
        @(negedge clk);
        ctl.rst_n = 1'b1;
      end
    join
    repeat (10) @(posedge clk);
    if (bnf_chk_pkg::chk_errors != 0) begin
      t.fail($sformatf(
             "%0d checker failures, first: %s", bnf_chk_pkg::chk_errors, bnf_chk_pkg::chk_first_msg
             ));
    end
    if (t.n_checks == 0) t.fail("no check ran");
    if (t.fails.size() == 0) begin
      $display("smoke: %0d checks", t.n_checks);
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %0d of %0d checks failed, first: %s", name, t.fails.size(),
               t.n_checks, t.fails[0]);
      $fatal(1);
    end
  end

endmodule
