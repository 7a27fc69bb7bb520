// bnf_dma: DMA between host memory and codeword buffer slots.
//
// Function: bnf_dma_h2s stages program sectors (host to slot, CRC-32 generated, encoder
//   started, dh_stg reported); bnf_dma_s2h writes corrected read sectors to the host (slot to
//   host, CRC-32 checked, ds_done reported). The halves are independent; both follow the abort
//   broadcast. This module connects them and shares the tag-table lookup: the slot-to-host
//   half has it in the cycle after it accepts a sector, the host-to-slot half (abort mark of a
//   new staging job) in any other cycle.
// Latency and handshakes: see bnf_dma_h2s and bnf_dma_s2h; all handshakes valid/ready.
`include "bnf_assert.vh"
module bnf_dma #(
    parameter integer XOR_CTX   = 4,
    parameter integer NUM_TAGS  = 64,
    parameter integer AXI_DW    = 128,
    parameter integer AXI_AW    = 48,
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer BUF_SLOTS = 128,
    parameter integer NUM_CODES = 4,
    parameter integer BCH_T_MAX = 8
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // staging job from the queue manager
    input  wire                                   qm_h2s_valid,
    output wire                                   qm_h2s_ready,
    input  wire [           $clog2(NUM_TAGS)-1:0] qm_h2s_tag,
    input  wire [                     AXI_AW-1:0] qm_h2s_daddr,
    input  wire [                     AXI_AW-1:0] qm_h2s_maddr,
    input  wire [                            3:0] qm_h2s_cw_cnt,
    input  wire [                            1:0] qm_h2s_code,
    input  wire [                            1:0] qm_h2s_xmode,
    input  wire [                            3:0] qm_h2s_xctx,
    input  wire [                            4:0] qm_h2s_xcnt,
    // code table: outer BCH strength per code, write hold, codes in use by staging jobs
    input  wire [                4*NUM_CODES-1:0] cfg_bch_t,
    input  wire [                  NUM_CODES-1:0] ctab_hold,
    output wire [                  NUM_CODES-1:0] dh_code_busy,
    // buffer agent dh: allocate, write, free
    output wire                                   dh_alloc_valid,
    input  wire                                   dh_alloc_ready,
    output wire                                   dh_alloc_pool,
    output wire [                            3:0] dh_alloc_n,
    input  wire                                   dh_agnt_valid,
    input  wire [          $clog2(BUF_SLOTS)-1:0] dh_agnt_slot,
    output wire                                   dh_wr_valid,
    input  wire                                   dh_wr_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] dh_wr_slot,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] dh_wr_word,
    output wire [                     AXI_DW-1:0] dh_wr_data,
    output wire                                   dh_free_valid,
    input  wire                                   dh_free_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] dh_free_slot,
    // AXI read requester (host to slot)
    output wire                                   dh_ar_valid,
    input  wire                                   dh_ar_ready,
    output wire [                            3:0] dh_ar_id,
    output wire [                     AXI_AW-1:0] dh_ar_addr,
    output wire [                            7:0] dh_ar_len,
    input  wire                                   dh_r_valid,
    output wire                                   dh_r_ready,
    input  wire [                            3:0] dh_r_id,
    input  wire [                     AXI_DW-1:0] dh_r_data,
    input  wire [                            1:0] dh_r_resp,
    input  wire                                   dh_r_last,
    // encoder job and done
    output wire                                   enc_job_valid,
    input  wire                                   enc_job_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] enc_job_slot,
    output wire [                            1:0] enc_job_code,
    output wire [           $clog2(NUM_TAGS)-1:0] enc_job_tag,
    input  wire                                   enc_done_valid,
    output wire                                   enc_done_ready,
    input  wire [          $clog2(BUF_SLOTS)-1:0] enc_done_slot,
    input  wire [           $clog2(NUM_TAGS)-1:0] enc_done_tag,
    // staged codeword report to the scheduler
    output wire                                   dh_stg_valid,
    input  wire                                   dh_stg_ready,
    output wire [           $clog2(NUM_TAGS)-1:0] dh_stg_tag,
    output wire [                            2:0] dh_stg_cw,
    output wire [          $clog2(BUF_SLOTS)-1:0] dh_stg_slot,
    output wire                                   dh_stg_err,
    output wire                                   dh_stg_sinc,
    // XOR context store and state (host-to-slot half; the Cross-die XOR parity page)
    output wire                                   dh_xa_valid,
    output wire [                            3:0] dh_xa_ctx,
    output wire [                            2:0] dh_xa_sec,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] dh_xa_word,
    output wire [                     AXI_DW-1:0] dh_xa_data,
    output wire                                   dh_xr_req_valid,
    input  wire                                   dh_xr_req_ready,
    output wire [                            3:0] dh_xr_req_ctx,
    output wire [                            2:0] dh_xr_req_sec,
    input  wire                                   xs_xr_valid,
    output wire                                   xs_xr_ready,
    input  wire [                     AXI_DW-1:0] xs_xr_data,
    input  wire                                   xs_xr_last,
    output wire                                   dh_xe_staged,
    output wire [                            3:0] dh_xe_staged_ctx,
    output wire                                   dh_xe_mfail,
    output wire [                            3:0] dh_xe_mfail_ctx,
    output wire [                            1:0] dh_xe_clear,
    output wire [                            7:0] dh_xe_clear_ctx,
    output wire                                   dh_xe_sinc,
    output wire [                            1:0] dh_xrec_live,
    output wire [                            3:0] dh_xrec_mode,
    output wire [                            7:0] dh_xrec_ctx,
    input  wire [                  XOR_CTX*5-1:0] xs_count,
    input  wire [                    XOR_CTX-1:0] xs_broken,
    // sector release from the recovery controller
    input  wire                                   rc_s2h_valid,
    output wire                                   rc_s2h_ready,
    input  wire [           $clog2(NUM_TAGS)-1:0] rc_s2h_tag,
    input  wire [          $clog2(BUF_SLOTS)-1:0] rc_s2h_ctx,
    input  wire [          $clog2(BUF_SLOTS)-1:0] rc_s2h_slot,
    input  wire [                            2:0] rc_s2h_cw,
    // tag-table lookup
    output wire [           $clog2(NUM_TAGS)-1:0] ds_tt_tag,
    input  wire [                     AXI_AW-1:0] qm_tt_daddr,
    input  wire [                     AXI_AW-1:0] qm_tt_maddr,
    input  wire [                            2:0] qm_tt_cw_start,
    input  wire                                   qm_tt_aborted,
    // buffer agent ds: read request, read data, free
    output wire                                   ds_rreq_valid,
    input  wire                                   ds_rreq_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] ds_rreq_slot,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ds_rreq_word,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ds_rreq_len,
    input  wire                                   ds_rdat_valid,
    output wire                                   ds_rdat_ready,
    input  wire [                     AXI_DW-1:0] ds_rdat_data,
    input  wire                                   ds_rdat_last,
    output wire                                   ds_free_valid,
    input  wire                                   ds_free_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] ds_free_slot,
    // AXI write requester (slot to host)
    output wire                                   ds_aw_valid,
    input  wire                                   ds_aw_ready,
    output wire [                            3:0] ds_aw_id,
    output wire [                     AXI_AW-1:0] ds_aw_addr,
    output wire [                            7:0] ds_aw_len,
    output wire                                   ds_w_valid,
    input  wire                                   ds_w_ready,
    output wire [                     AXI_DW-1:0] ds_w_data,
    output wire [                   AXI_DW/8-1:0] ds_w_strb,
    output wire                                   ds_w_last,
    input  wire                                   ds_b_valid,
    output wire                                   ds_b_ready,
    input  wire [                            3:0] ds_b_id,
    input  wire [                            1:0] ds_b_resp,
    // sector written, to the recovery controller
    output wire                                   ds_done_valid,
    input  wire                                   ds_done_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] ds_done_ctx,
    output wire [                            7:0] ds_done_status,
    // abort broadcast
    input  wire                                   qm_abort_valid,
    input  wire [           $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    // result area of a read-level sweep (sweep controller), and its end (a pulse)
    input  wire                                   rs_valid,
    output wire                                   rs_ready,
    input  wire [           $clog2(NUM_TAGS)-1:0] rs_tag,
    input  wire [                          255:0] rs_data,
    output wire                                   rs_done_valid,
    output wire [                            7:0] rs_done_status
);
  localparam integer TAG_W = $clog2(NUM_TAGS);

  // Tag-table lookup port: the slot-to-host half first (its capture cycle is fixed), then the
  // host-to-slot half, then the result-area writer.
  wire             s2h_tt_req;
  wire [TAG_W-1:0] s2h_tt_tag;
  wire             h2s_tt_req;
  wire             h2s_tt_gnt;
  wire [TAG_W-1:0] h2s_tt_tag;
  wire             res_tt_req;
  wire             res_tt_gnt;
  wire [TAG_W-1:0] res_tt_tag;

  assign h2s_tt_gnt = h2s_tt_req && !s2h_tt_req;
  assign res_tt_gnt = res_tt_req && !s2h_tt_req && !h2s_tt_req;
  assign ds_tt_tag  = s2h_tt_req ? s2h_tt_tag : (h2s_tt_req ? h2s_tt_tag : res_tt_tag);

  // Slot-to-host half's write requester, merged with the result-area writer's (bnf_dma_res).
  wire                s2h_aw_valid;
  wire                s2h_aw_ready;
  wire [         3:0] s2h_aw_id;
  wire [  AXI_AW-1:0] s2h_aw_addr;
  wire [         7:0] s2h_aw_len;
  wire                s2h_w_valid;
  wire                s2h_w_ready;
  wire [  AXI_DW-1:0] s2h_w_data;
  wire [AXI_DW/8-1:0] s2h_w_strb;
  wire                s2h_w_last;
  wire                s2h_b_valid;
  wire                s2h_b_ready;

  bnf_dma_h2s #(
      .XOR_CTX  (XOR_CTX),
      .NUM_TAGS (NUM_TAGS),
      .AXI_DW   (AXI_DW),
      .AXI_AW   (AXI_AW),
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BUF_SLOTS(BUF_SLOTS),
      .NUM_CODES(NUM_CODES),
      .BCH_T_MAX(BCH_T_MAX)
  ) u_h2s (
      .clk             (clk),
      .rst_n           (rst_n),
      .qm_h2s_valid    (qm_h2s_valid),
      .qm_h2s_ready    (qm_h2s_ready),
      .qm_h2s_tag      (qm_h2s_tag),
      .qm_h2s_daddr    (qm_h2s_daddr),
      .qm_h2s_maddr    (qm_h2s_maddr),
      .qm_h2s_cw_cnt   (qm_h2s_cw_cnt),
      .qm_h2s_code     (qm_h2s_code),
      .qm_h2s_xmode    (qm_h2s_xmode),
      .qm_h2s_xctx     (qm_h2s_xctx),
      .qm_h2s_xcnt     (qm_h2s_xcnt),
      .cfg_bch_t       (cfg_bch_t),
      .ctab_hold       (ctab_hold),
      .dh_code_busy    (dh_code_busy),
      .dh_alloc_valid  (dh_alloc_valid),
      .dh_alloc_ready  (dh_alloc_ready),
      .dh_alloc_pool   (dh_alloc_pool),
      .dh_alloc_n      (dh_alloc_n),
      .dh_agnt_valid   (dh_agnt_valid),
      .dh_agnt_slot    (dh_agnt_slot),
      .dh_wr_valid     (dh_wr_valid),
      .dh_wr_ready     (dh_wr_ready),
      .dh_wr_slot      (dh_wr_slot),
      .dh_wr_word      (dh_wr_word),
      .dh_wr_data      (dh_wr_data),
      .dh_free_valid   (dh_free_valid),
      .dh_free_ready   (dh_free_ready),
      .dh_free_slot    (dh_free_slot),
      .dh_ar_valid     (dh_ar_valid),
      .dh_ar_ready     (dh_ar_ready),
      .dh_ar_id        (dh_ar_id),
      .dh_ar_addr      (dh_ar_addr),
      .dh_ar_len       (dh_ar_len),
      .dh_r_valid      (dh_r_valid),
      .dh_r_ready      (dh_r_ready),
      .dh_r_id         (dh_r_id),
      .dh_r_data       (dh_r_data),
      .dh_r_resp       (dh_r_resp),
      .dh_r_last       (dh_r_last),
      .enc_job_valid   (enc_job_valid),
      .enc_job_ready   (enc_job_ready),
      .enc_job_slot    (enc_job_slot),
      .enc_job_code    (enc_job_code),
      .enc_job_tag     (enc_job_tag),
      .enc_done_valid  (enc_done_valid),
      .enc_done_ready  (enc_done_ready),
      .enc_done_slot   (enc_done_slot),
      .enc_done_tag    (enc_done_tag),
      .dh_stg_valid    (dh_stg_valid),
      .dh_stg_ready    (dh_stg_ready),
      .dh_stg_tag      (dh_stg_tag),
      .dh_stg_cw       (dh_stg_cw),
      .dh_stg_slot     (dh_stg_slot),
      .dh_stg_err      (dh_stg_err),
      .dh_stg_sinc     (dh_stg_sinc),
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
      .xs_count        (xs_count),
      .xs_broken       (xs_broken),
      .qm_abort_valid  (qm_abort_valid),
      .qm_abort_tag    (qm_abort_tag),
      .dh_tt_req       (h2s_tt_req),
      .dh_tt_gnt       (h2s_tt_gnt),
      .dh_tt_tag       (h2s_tt_tag),
      .dh_tt_aborted   (qm_tt_aborted)
  );

  bnf_dma_s2h #(
      .NUM_TAGS (NUM_TAGS),
      .AXI_DW   (AXI_DW),
      .AXI_AW   (AXI_AW),
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_s2h (
      .clk           (clk),
      .rst_n         (rst_n),
      .rc_s2h_valid  (rc_s2h_valid),
      .rc_s2h_ready  (rc_s2h_ready),
      .rc_s2h_tag    (rc_s2h_tag),
      .rc_s2h_ctx    (rc_s2h_ctx),
      .rc_s2h_slot   (rc_s2h_slot),
      .rc_s2h_cw     (rc_s2h_cw),
      .ds_tt_req     (s2h_tt_req),
      .ds_tt_tag     (s2h_tt_tag),
      .qm_tt_daddr   (qm_tt_daddr),
      .qm_tt_maddr   (qm_tt_maddr),
      .qm_tt_cw_start(qm_tt_cw_start),
      .qm_tt_aborted (qm_tt_aborted),
      .ds_rreq_valid (ds_rreq_valid),
      .ds_rreq_ready (ds_rreq_ready),
      .ds_rreq_slot  (ds_rreq_slot),
      .ds_rreq_word  (ds_rreq_word),
      .ds_rreq_len   (ds_rreq_len),
      .ds_rdat_valid (ds_rdat_valid),
      .ds_rdat_ready (ds_rdat_ready),
      .ds_rdat_data  (ds_rdat_data),
      .ds_rdat_last  (ds_rdat_last),
      .ds_free_valid (ds_free_valid),
      .ds_free_ready (ds_free_ready),
      .ds_free_slot  (ds_free_slot),
      .ds_aw_valid   (s2h_aw_valid),
      .ds_aw_ready   (s2h_aw_ready),
      .ds_aw_id      (s2h_aw_id),
      .ds_aw_addr    (s2h_aw_addr),
      .ds_aw_len     (s2h_aw_len),
      .ds_w_valid    (s2h_w_valid),
      .ds_w_ready    (s2h_w_ready),
      .ds_w_data     (s2h_w_data),
      .ds_w_strb     (s2h_w_strb),
      .ds_w_last     (s2h_w_last),
      .ds_b_valid    (s2h_b_valid),
      .ds_b_ready    (s2h_b_ready),
      .ds_b_id       (ds_b_id),
      .ds_b_resp     (ds_b_resp),
      .ds_done_valid (ds_done_valid),
      .ds_done_ready (ds_done_ready),
      .ds_done_ctx   (ds_done_ctx),
      .ds_done_status(ds_done_status),
      .qm_abort_valid(qm_abort_valid),
      .qm_abort_tag  (qm_abort_tag)
  );

  // Result areas of read-level sweeps share the write port with the slot-to-host half.
  bnf_dma_res #(
      .NUM_TAGS(NUM_TAGS),
      .AXI_DW  (AXI_DW),
      .AXI_AW  (AXI_AW)
  ) u_res (
      .clk           (clk),
      .rst_n         (rst_n),
      .rs_valid      (rs_valid),
      .rs_ready      (rs_ready),
      .rs_tag        (rs_tag),
      .rs_data       (rs_data),
      .rs_done_valid (rs_done_valid),
      .rs_done_status(rs_done_status),
      .tt_req        (res_tt_req),
      .tt_gnt        (res_tt_gnt),
      .tt_tag        (res_tt_tag),
      .qm_tt_daddr   (qm_tt_daddr),
      .qm_tt_aborted (qm_tt_aborted),
      .s2h_aw_valid  (s2h_aw_valid),
      .s2h_aw_ready  (s2h_aw_ready),
      .s2h_aw_id     (s2h_aw_id),
      .s2h_aw_addr   (s2h_aw_addr),
      .s2h_aw_len    (s2h_aw_len),
      .s2h_w_valid   (s2h_w_valid),
      .s2h_w_ready   (s2h_w_ready),
      .s2h_w_data    (s2h_w_data),
      .s2h_w_strb    (s2h_w_strb),
      .s2h_w_last    (s2h_w_last),
      .s2h_b_valid   (s2h_b_valid),
      .s2h_b_ready   (s2h_b_ready),
      .ds_aw_valid   (ds_aw_valid),
      .ds_aw_ready   (ds_aw_ready),
      .ds_aw_id      (ds_aw_id),
      .ds_aw_addr    (ds_aw_addr),
      .ds_aw_len     (ds_aw_len),
      .ds_w_valid    (ds_w_valid),
      .ds_w_ready    (ds_w_ready),
      .ds_w_data     (ds_w_data),
      .ds_w_strb     (ds_w_strb),
      .ds_w_last     (ds_w_last),
      .ds_b_valid    (ds_b_valid),
      .ds_b_ready    (ds_b_ready),
      .ds_b_id       (ds_b_id),
      .ds_b_resp     (ds_b_resp)
  );

endmodule
