// Stripe staging testbench: bnf_dma_h2s with the cross-die XOR engine bnf_xor (the Cross-die
// XOR parity page), with their bound checkers; the test class bnf_xor_dma_test plays every
// other unit. Parameters per configuration (-G): XOR_CTX, AXI_DW, Z_MAX, BC_MAX.
// +test=stripe|mixed.
module bnf_xor_dma_tb;
  parameter int XOR_CTX = 4;
  parameter int AXI_DW = 128;
  parameter int Z_MAX = 128;
  parameter int BC_MAX = 144;
  localparam int NUM_TAGS = 8;
  localparam int BUF_SLOTS = 16;
  localparam int WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam int SLOT_W = $clog2(BUF_SLOTS);
  localparam int TAG_W = $clog2(NUM_TAGS);

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bnf_xor_dma_if #(
      .W      (AXI_DW),
      .WORD_W (WORD_W),
      .SLOT_W (SLOT_W),
      .TAG_W  (TAG_W),
      .XOR_CTX(XOR_CTX)
  ) vif (
      .clk(clk)
  );

  logic                  dh_xa_valid;
  logic [           3:0] dh_xa_ctx;
  logic [           2:0] dh_xa_sec;
  logic [    WORD_W-1:0] dh_xa_word;
  logic [    AXI_DW-1:0] dh_xa_data;
  logic                  dh_xr_req_valid;
  logic                  dh_xr_req_ready;
  logic [           3:0] dh_xr_req_ctx;
  logic [           2:0] dh_xr_req_sec;
  logic                  xs_xr_valid;
  logic                  xs_xr_ready;
  logic [    AXI_DW-1:0] xs_xr_data;
  logic                  xs_xr_last;
  logic                  dh_xe_staged;
  logic [           3:0] dh_xe_staged_ctx;
  logic                  dh_xe_mfail;
  logic [           3:0] dh_xe_mfail_ctx;
  logic [           1:0] dh_xe_clear;
  logic [           7:0] dh_xe_clear_ctx;
  logic                  dh_xe_sinc;
  logic [           1:0] dh_xrec_live;
  logic [           3:0] dh_xrec_mode;
  logic [           7:0] dh_xrec_ctx;
  logic                  dh_tt_gnt;
  logic [     TAG_W-1:0] dh_tt_tag;
  logic                  enc_code_unused;
  logic [           1:0] enc_job_code;
  logic [     TAG_W-1:0] enc_job_tag;
  logic                  dh_alloc_pool;
  logic [           3:0] dh_ar_id;
  logic [XOR_CTX*32-1:0] sts_xor_ctx_state;
  logic [          31:0] sts_xor_err_cnt;

  assign dh_tt_gnt = vif.dh_tt_req;

  bnf_dma_h2s #(
      .XOR_CTX  (XOR_CTX),
      .NUM_TAGS (NUM_TAGS),
      .AXI_DW   (AXI_DW),
      .AXI_AW   (48),
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BUF_SLOTS(BUF_SLOTS),
      // the configuration's largest outer BCH strength (no code of this test uses BCH)
      .NUM_CODES(4),
      .BCH_T_MAX((AXI_DW == 64) ? 4 : 8)
  ) u_h2s (
      .clk             (clk),
      .rst_n           (vif.rst_n),
      .qm_h2s_valid    (vif.qm_h2s_valid),
      .qm_h2s_ready    (vif.qm_h2s_ready),
      .qm_h2s_tag      (vif.qm_h2s_tag),
      .qm_h2s_daddr    (vif.qm_h2s_daddr),
      .qm_h2s_maddr    (vif.qm_h2s_maddr),
      .qm_h2s_cw_cnt   (vif.qm_h2s_cw_cnt),
      .qm_h2s_code     (2'd0),
      .qm_h2s_xmode    (vif.qm_h2s_xmode),
      .qm_h2s_xctx     (vif.qm_h2s_xctx),
      .qm_h2s_xcnt     (vif.qm_h2s_xcnt),
      .dh_alloc_valid  (vif.dh_alloc_valid),
      .dh_alloc_ready  (vif.dh_alloc_ready),
      .dh_alloc_pool   (dh_alloc_pool),
      .dh_alloc_n      (vif.dh_alloc_n),
      .dh_agnt_valid   (vif.dh_agnt_valid),
      .dh_agnt_slot    (vif.dh_agnt_slot),
      .dh_wr_valid     (vif.dh_wr_valid),
      .dh_wr_ready     (vif.dh_wr_ready),
      .dh_wr_slot      (vif.dh_wr_slot),
      .dh_wr_word      (vif.dh_wr_word),
      .dh_wr_data      (vif.dh_wr_data),
      .dh_free_valid   (vif.dh_free_valid),
      .dh_free_ready   (vif.dh_free_ready),
      .dh_free_slot    (vif.dh_free_slot),
      .dh_ar_valid     (vif.dh_ar_valid),
      .dh_ar_ready     (vif.dh_ar_ready),
      .dh_ar_id        (dh_ar_id),
      .dh_ar_addr      (vif.dh_ar_addr),
      .dh_ar_len       (vif.dh_ar_len),
      .dh_r_valid      (vif.dh_r_valid),
      .dh_r_ready      (vif.dh_r_ready),
      .dh_r_id         (4'd5),
      .dh_r_data       (vif.dh_r_data),
      .dh_r_resp       (vif.dh_r_resp),
      .dh_r_last       (vif.dh_r_last),
      .enc_job_valid   (vif.enc_job_valid),
      .enc_job_ready   (vif.enc_job_ready),
      .enc_job_slot    (vif.enc_job_slot),
      .enc_job_code    (enc_job_code),
      .enc_job_tag     (enc_job_tag),
      .enc_done_valid  (vif.enc_done_valid),
      .enc_done_ready  (vif.enc_done_ready),
      .enc_done_slot   (vif.enc_done_slot),
      .enc_done_tag    ('0),
      .dh_stg_valid    (vif.dh_stg_valid),
      .dh_stg_ready    (vif.dh_stg_ready),
      .dh_stg_tag      (vif.dh_stg_tag),
      .dh_stg_cw       (vif.dh_stg_cw),
      .dh_stg_slot     (vif.dh_stg_slot),
      .dh_stg_err      (vif.dh_stg_err),
      .dh_stg_sinc     (vif.dh_stg_sinc),
      .dh_xa_valid     (dh_xa_valid),
      .dh_xa_ctx       (dh_xa_ctx),
      .dh_xa_sec       (dh_xa_sec),
      .dh_xa_word      (dh_xa_word),
      .dh_xa_data      (dh_xa_data),
      .dh_xr_req_valid (dh_xr_req_valid),
      .dh_xr_req_ready (dh_xr_req_ready),
      .dh_xr_req_ctx   (dh_xr_req_ctx),
      .dh_xr_req_sec   (dh_xr_req_sec),
      .xs_xr_valid     (xs_xr_valid),
      .xs_xr_ready     (xs_xr_ready),
      .xs_xr_data      (xs_xr_data),
      .xs_xr_last      (xs_xr_last),
      .dh_xe_staged    (dh_xe_staged),
      .dh_xe_staged_ctx(dh_xe_staged_ctx),
      .dh_xe_mfail     (dh_xe_mfail),
      .dh_xe_mfail_ctx (dh_xe_mfail_ctx),
      .dh_xe_clear     (dh_xe_clear),
      .dh_xe_clear_ctx (dh_xe_clear_ctx),
      .dh_xe_sinc      (dh_xe_sinc),
      .dh_xrec_live    (dh_xrec_live),
      .dh_xrec_mode    (dh_xrec_mode),
      .dh_xrec_ctx     (dh_xrec_ctx),
      .xs_count        (vif.xs_count),
      .xs_broken       (vif.xs_broken),
      .qm_abort_valid  (vif.qm_abort_valid),
      .qm_abort_tag    (vif.qm_abort_tag),
      .dh_tt_req       (vif.dh_tt_req),
      .dh_tt_gnt       (dh_tt_gnt),
      .dh_tt_tag       (dh_tt_tag),
      .dh_tt_aborted   (vif.dh_tt_aborted),
      // ports of units added beside this one, not used by this testbench
      .cfg_bch_t       ('0),
      .ctab_hold       ('0),
      .dh_code_busy    ()
  );

  bnf_xor #(
      .XOR_CTX(XOR_CTX),
      .AXI_DW (AXI_DW),
      .Z_MAX  (Z_MAX),
      .BC_MAX (BC_MAX)
  ) u_xor (
      .clk              (clk),
      .rst_n            (vif.rst_n),
      .dh_xa_valid      (dh_xa_valid),
      .dh_xa_ctx        (dh_xa_ctx),
      .dh_xa_sec        (dh_xa_sec),
      .dh_xa_word       (dh_xa_word),
      .dh_xa_data       (dh_xa_data),
      .dh_xr_req_valid  (dh_xr_req_valid),
      .dh_xr_req_ready  (dh_xr_req_ready),
      .dh_xr_req_ctx    (dh_xr_req_ctx),
      .dh_xr_req_sec    (dh_xr_req_sec),
      .xs_xr_valid      (xs_xr_valid),
      .xs_xr_ready      (xs_xr_ready),
      .xs_xr_data       (xs_xr_data),
      .xs_xr_last       (xs_xr_last),
      .dh_xe_staged     (dh_xe_staged),
      .dh_xe_staged_ctx (dh_xe_staged_ctx),
      .dh_xe_mfail      (dh_xe_mfail),
      .dh_xe_mfail_ctx  (dh_xe_mfail_ctx),
      .dh_xe_clear      (dh_xe_clear),
      .dh_xe_clear_ctx  (dh_xe_clear_ctx),
      .dh_xe_sinc       (dh_xe_sinc),
      .dh_xrec_live     (dh_xrec_live),
      .dh_xrec_mode     (dh_xrec_mode),
      .dh_xrec_ctx      (dh_xrec_ctx),
      .xs_count         (vif.xs_count),
      .xs_broken        (vif.xs_broken),
      .rg_perf_clear    (1'b0),
      .sts_xor_ctx_state(sts_xor_ctx_state),
      .sts_xor_err_cnt  (sts_xor_err_cnt)
  );

  initial begin : main
    string name;
    bnf_xor_dma_test #(AXI_DW, WORD_W, SLOT_W, TAG_W, XOR_CTX) t;
    if (!$value$plusargs("test=%s", name)) name = "stripe";
    t = new(vif);
    t.run(name);
  end

  initial begin : watchdog
    #100ms;
    $display("TEST FAILED: xor_dma: watchdog");
    $finish;
  end
endmodule
