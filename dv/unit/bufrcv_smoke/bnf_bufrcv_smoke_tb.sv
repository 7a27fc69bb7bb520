// bnf_bufrcv_smoke_tb: smoke test of bnf_buf, bnf_dma, bnf_ldpc_soft and bnf_rcv.
//
// The four units are connected as in the top level (DMA and combiner on their buffer ports,
// recovery controller to DMA, combiner and buffer free port); every other port goes to the
// interface, where the agent classes of bnf_bufrcv_smoke_pkg model the PHY adapters, the
// encoder, the decoders, the scheduler, the queue manager and host memory. The test prints one
// TEST PASSED or TEST FAILED line; a cycle watchdog fails it on a hang.
module bnf_bufrcv_smoke_tb;
`ifdef BNF_SMOKE_BOOT
  `include "bnf_cfg_boot.vh"
  localparam string CFG_NAME = "boot";
`else
  `include "bnf_cfg_enterprise.vh"
  localparam string CFG_NAME = "enterprise";
`endif
  localparam int W = AXI_DW;
  localparam int SLOT_W = $clog2(BUF_SLOTS);
  localparam int WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam int TAG_W = $clog2(NUM_TAGS);

  bnf_bufrcv_smoke_if vif ();

  // Interconnect between the units
  logic              dh_alloc_valid;
  logic              dh_alloc_ready;
  logic              dh_alloc_pool;
  logic [       3:0] dh_alloc_n;
  logic              dh_agnt_valid;
  logic [SLOT_W-1:0] dh_agnt_slot;
  logic              dh_wr_valid;
  logic              dh_wr_ready;
  logic [SLOT_W-1:0] dh_wr_slot;
  logic [WORD_W-1:0] dh_wr_word;
  logic [     W-1:0] dh_wr_data;
  logic              dh_free_valid;
  logic              dh_free_ready;
  logic [SLOT_W-1:0] dh_free_slot;
  logic              ds_rreq_valid;
  logic              ds_rreq_ready;
  logic [SLOT_W-1:0] ds_rreq_slot;
  logic [WORD_W-1:0] ds_rreq_word;
  logic [WORD_W-1:0] ds_rreq_len;
  logic              ds_rdat_valid;
  logic              ds_rdat_ready;
  logic [     W-1:0] ds_rdat_data;
  logic              ds_rdat_last;
  logic              ds_free_valid;
  logic              ds_free_ready;
  logic [SLOT_W-1:0] ds_free_slot;
  logic [       2:0] sc_rreq_valid;
  logic [       2:0] sc_rreq_ready;
  logic [SLOT_W-1:0] sc_rreq_slot   [3];
  logic [WORD_W-1:0] sc_rreq_word   [3];
  logic [WORD_W-1:0] sc_rreq_len    [3];
  logic [       2:0] sc_rdat_valid;
  logic [       2:0] sc_rdat_ready;
  logic [     W-1:0] sc_rdat_data   [3];
  logic [       2:0] sc_rdat_last;
  logic              rc_s2h_valid;
  logic              rc_s2h_ready;
  logic [ TAG_W-1:0] rc_s2h_tag;
  logic [SLOT_W-1:0] rc_s2h_ctx;
  logic [SLOT_W-1:0] rc_s2h_slot;
  logic [       2:0] rc_s2h_cw;
  logic              ds_done_valid;
  logic              ds_done_ready;
  logic [SLOT_W-1:0] ds_done_ctx;
  logic [       7:0] ds_done_status;
  logic              rc_free_valid;
  logic              rc_free_ready;
  logic [SLOT_W-1:0] rc_free_slot;

  bnf_buf #(
      .NUM_CH   (NUM_CH),
      .NUM_BF   (NUM_BF),
      .AXI_DW   (AXI_DW),
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BUF_SLOTS(BUF_SLOTS),
      .BUF_BANKS(BUF_BANKS)
  ) u_buf (
      .clk              (vif.clk),
      .rst_n            (vif.rst_n),
      .ph_rreq_valid    (vif.ph_rreq_valid),
      .ph_rreq_ready    (vif.ph_rreq_ready),
      .ph_rreq_slot     (vif.ph_rreq_slot),
      .ph_rreq_word     (vif.ph_rreq_word),
      .ph_rreq_len      (vif.ph_rreq_len),
      .ph_rdat_valid    (vif.ph_rdat_valid),
      .ph_rdat_ready    (vif.ph_rdat_ready),
      .ph_rdat_data     (vif.ph_rdat_data),
      .ph_rdat_last     (vif.ph_rdat_last),
      .ph_wr_valid      (vif.ph_wr_valid),
      .ph_wr_ready      (vif.ph_wr_ready),
      .ph_wr_slot       (vif.ph_wr_slot),
      .ph_wr_word       (vif.ph_wr_word),
      .ph_wr_data       (vif.ph_wr_data),
      .ph_free_valid    (vif.ph_free_valid),
      .ph_free_ready    (vif.ph_free_ready),
      .ph_free_slot     (vif.ph_free_slot),
      .cs_alloc_valid   (vif.cs_alloc_valid),
      .cs_alloc_ready   (vif.cs_alloc_ready),
      .cs_alloc_pool    (vif.cs_alloc_pool),
      .cs_alloc_n       (vif.cs_alloc_n),
      .cs_agnt_valid    (vif.cs_agnt_valid),
      .cs_rc_alloc_valid(vif.cs_rc_alloc_valid),
      .cs_rc_alloc_ready(vif.cs_rc_alloc_ready),
      .cs_rc_alloc_n    (vif.cs_rc_alloc_n),
      .cs_rc_agnt_valid (vif.cs_rc_agnt_valid),
      .cs_agnt_slot     (vif.cs_agnt_slot),
      .enc_rreq_valid   (vif.enc_rreq_valid),
      .enc_rreq_ready   (vif.enc_rreq_ready),
      .enc_rreq_slot    (vif.enc_rreq_slot),
      .enc_rreq_word    (vif.enc_rreq_word),
      .enc_rreq_len     (vif.enc_rreq_len),
      .enc_rdat_valid   (vif.enc_rdat_valid),
      .enc_rdat_ready   (vif.enc_rdat_ready),
      .enc_rdat_data    (vif.enc_rdat_data),
      .enc_rdat_last    (vif.enc_rdat_last),
      .enc_wr_valid     (vif.enc_wr_valid),
      .enc_wr_ready     (vif.enc_wr_ready),
      .enc_wr_slot      (vif.enc_wr_slot),
      .enc_wr_word      (vif.enc_wr_word),
      .enc_wr_data      (vif.enc_wr_data),
      .bf_rreq_valid    (vif.bf_rreq_valid),
      .bf_rreq_ready    (vif.bf_rreq_ready),
      .bf_rreq_slot     (vif.bf_rreq_slot),
      .bf_rreq_word     (vif.bf_rreq_word),
      .bf_rreq_len      (vif.bf_rreq_len),
      .bf_rdat_valid    (vif.bf_rdat_valid),
      .bf_rdat_ready    (vif.bf_rdat_ready),
      .bf_rdat_data     (vif.bf_rdat_data),
      .bf_rdat_last     (vif.bf_rdat_last),
      .bf_wr_valid      (vif.bf_wr_valid),
      .bf_wr_ready      (vif.bf_wr_ready),
      .bf_wr_slot       (vif.bf_wr_slot),
      .bf_wr_word       (vif.bf_wr_word),
      .bf_wr_data       (vif.bf_wr_data),
      .sc0_rreq_valid   (sc_rreq_valid[0]),
      .sc0_rreq_ready   (sc_rreq_ready[0]),
      .sc0_rreq_slot    (sc_rreq_slot[0]),
      .sc0_rreq_word    (sc_rreq_word[0]),
      .sc0_rreq_len     (sc_rreq_len[0]),
      .sc0_rdat_valid   (sc_rdat_valid[0]),
      .sc0_rdat_ready   (sc_rdat_ready[0]),
      .sc0_rdat_data    (sc_rdat_data[0]),
      .sc0_rdat_last    (sc_rdat_last[0]),
      .sc1_rreq_valid   (sc_rreq_valid[1]),
      .sc1_rreq_ready   (sc_rreq_ready[1]),
      .sc1_rreq_slot    (sc_rreq_slot[1]),
      .sc1_rreq_word    (sc_rreq_word[1]),
      .sc1_rreq_len     (sc_rreq_len[1]),
      .sc1_rdat_valid   (sc_rdat_valid[1]),
      .sc1_rdat_ready   (sc_rdat_ready[1]),
      .sc1_rdat_data    (sc_rdat_data[1]),
      .sc1_rdat_last    (sc_rdat_last[1]),
      .sc2_rreq_valid   (sc_rreq_valid[2]),
      .sc2_rreq_ready   (sc_rreq_ready[2]),
      .sc2_rreq_slot    (sc_rreq_slot[2]),
      .sc2_rreq_word    (sc_rreq_word[2]),
      .sc2_rreq_len     (sc_rreq_len[2]),
      .sc2_rdat_valid   (sc_rdat_valid[2]),
      .sc2_rdat_ready   (sc_rdat_ready[2]),
      .sc2_rdat_data    (sc_rdat_data[2]),
      .sc2_rdat_last    (sc_rdat_last[2]),
      .ms_wr_valid      (vif.ms_wr_valid),
      .ms_wr_ready      (vif.ms_wr_ready),
      .ms_wr_slot       (vif.ms_wr_slot),
      .ms_wr_word       (vif.ms_wr_word),
      .ms_wr_data       (vif.ms_wr_data),
      .dh_wr_valid      (dh_wr_valid),
      .dh_wr_ready      (dh_wr_ready),
      .dh_wr_slot       (dh_wr_slot),
      .dh_wr_word       (dh_wr_word),
      .dh_wr_data       (dh_wr_data),
      .dh_alloc_valid   (dh_alloc_valid),
      .dh_alloc_ready   (dh_alloc_ready),
      .dh_alloc_pool    (dh_alloc_pool),
      .dh_alloc_n       (dh_alloc_n),
      .dh_agnt_valid    (dh_agnt_valid),
      .dh_agnt_slot     (dh_agnt_slot),
      .dh_free_valid    (dh_free_valid),
      .dh_free_ready    (dh_free_ready),
      .dh_free_slot     (dh_free_slot),
      .ds_rreq_valid    (ds_rreq_valid),
      .ds_rreq_ready    (ds_rreq_ready),
      .ds_rreq_slot     (ds_rreq_slot),
      .ds_rreq_word     (ds_rreq_word),
      .ds_rreq_len      (ds_rreq_len),
      .ds_rdat_valid    (ds_rdat_valid),
      .ds_rdat_ready    (ds_rdat_ready),
      .ds_rdat_data     (ds_rdat_data),
      .ds_rdat_last     (ds_rdat_last),
      .ds_free_valid    (ds_free_valid),
      .ds_free_ready    (ds_free_ready),
      .ds_free_slot     (ds_free_slot),
      .rc_free_valid    (rc_free_valid),
      .rc_free_ready    (rc_free_ready),
      .rc_free_slot     (rc_free_slot),
      .sd_free_valid    (1'b0),
      .sd_free_ready    (),
      .sd_free_slot     ({SLOT_W{1'b0}}),
      .cfg_pool_read_min(vif.cfg_pool_read_min),
      .sts_pool_free    (vif.sts_pool_free)
  );

  bnf_dma #(
      .XOR_CTX  (2),
      .NUM_TAGS (NUM_TAGS),
      .AXI_DW   (AXI_DW),
      .AXI_AW   (AXI_AW),
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BUF_SLOTS(BUF_SLOTS),
      .NUM_CODES(4),
      .BCH_T_MAX((AXI_DW == 64) ? 4 : 8)
  ) u_dma (
      .clk             (vif.clk),
      .rst_n           (vif.rst_n),
      .qm_h2s_valid    (vif.qm_h2s_valid),
      .qm_h2s_ready    (vif.qm_h2s_ready),
      .qm_h2s_tag      (vif.qm_h2s_tag),
      .qm_h2s_daddr    (vif.qm_h2s_daddr),
      .qm_h2s_maddr    (vif.qm_h2s_maddr),
      .qm_h2s_cw_cnt   (vif.qm_h2s_cw_cnt),
      .qm_h2s_code     (vif.qm_h2s_code),
      .qm_h2s_xmode    (2'd0),
      .qm_h2s_xctx     (4'd0),
      .qm_h2s_xcnt     (5'd0),
      // codes without outer BCH parity, never being written
      .cfg_bch_t       (16'd0),
      .ctab_hold       (4'd0),
      .dh_code_busy    (),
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
      .dh_ar_valid     (vif.dh_ar_valid),
      .dh_ar_ready     (vif.dh_ar_ready),
      .dh_ar_id        (vif.dh_ar_id),
      .dh_ar_addr      (vif.dh_ar_addr),
      .dh_ar_len       (vif.dh_ar_len),
      .dh_r_valid      (vif.dh_r_valid),
      .dh_r_ready      (vif.dh_r_ready),
      .dh_r_id         (vif.dh_r_id),
      .dh_r_data       (vif.dh_r_data),
      .dh_r_resp       (vif.dh_r_resp),
      .dh_r_last       (vif.dh_r_last),
      .enc_job_valid   (vif.enc_job_valid),
      .enc_job_ready   (vif.enc_job_ready),
      .enc_job_slot    (vif.enc_job_slot),
      .enc_job_code    (vif.enc_job_code),
      .enc_job_tag     (vif.enc_job_tag),
      .enc_done_valid  (vif.enc_done_valid),
      .enc_done_ready  (vif.enc_done_ready),
      .enc_done_slot   (vif.enc_done_slot),
      .enc_done_tag    (vif.enc_done_tag),
      .dh_stg_valid    (vif.dh_stg_valid),
      .dh_stg_ready    (vif.dh_stg_ready),
      .dh_stg_tag      (vif.dh_stg_tag),
      .dh_stg_cw       (vif.dh_stg_cw),
      .dh_stg_slot     (vif.dh_stg_slot),
      .dh_stg_err      (vif.dh_stg_err),
      // no stripes in this test: the XOR hooks are idle
      .dh_stg_sinc     (),
      .dh_xa_valid     (),
      .dh_xa_ctx       (),
      .dh_xa_sec       (),
      .dh_xa_word      (),
      .dh_xa_data      (),
      .dh_xr_req_valid (),
      .dh_xr_req_ready (1'b0),
      .dh_xr_req_ctx   (),
      .dh_xr_req_sec   (),
      .xs_xr_valid     (1'b0),
      .xs_xr_ready     (),
      .xs_xr_data      ('0),
      .xs_xr_last      (1'b0),
      .dh_xe_staged    (),
      .dh_xe_staged_ctx(),
      .dh_xe_mfail     (),
      .dh_xe_mfail_ctx (),
      .dh_xe_clear     (),
      .dh_xe_clear_ctx (),
      .dh_xe_sinc      (),
      .dh_xrec_live    (),
      .dh_xrec_mode    (),
      .dh_xrec_ctx     (),
      .xs_count        ('0),
      .xs_broken       ('0),
      .rc_s2h_valid    (rc_s2h_valid),
      .rc_s2h_ready    (rc_s2h_ready),
      .rc_s2h_tag      (rc_s2h_tag),
      .rc_s2h_ctx      (rc_s2h_ctx),
      .rc_s2h_slot     (rc_s2h_slot),
      .rc_s2h_cw       (rc_s2h_cw),
      .ds_tt_tag       (vif.ds_tt_tag),
      .qm_tt_daddr     (vif.qm_tt_daddr),
      .qm_tt_maddr     (vif.qm_tt_maddr),
      .qm_tt_cw_start  (vif.qm_tt_cw_start),
      .qm_tt_aborted   (vif.qm_tt_aborted),
      .ds_rreq_valid   (ds_rreq_valid),
      .ds_rreq_ready   (ds_rreq_ready),
      .ds_rreq_slot    (ds_rreq_slot),
      .ds_rreq_word    (ds_rreq_word),
      .ds_rreq_len     (ds_rreq_len),
      .ds_rdat_valid   (ds_rdat_valid),
      .ds_rdat_ready   (ds_rdat_ready),
      .ds_rdat_data    (ds_rdat_data),
      .ds_rdat_last    (ds_rdat_last),
      .ds_free_valid   (ds_free_valid),
      .ds_free_ready   (ds_free_ready),
      .ds_free_slot    (ds_free_slot),
      .ds_aw_valid     (vif.ds_aw_valid),
      .ds_aw_ready     (vif.ds_aw_ready),
      .ds_aw_id        (vif.ds_aw_id),
      .ds_aw_addr      (vif.ds_aw_addr),
      .ds_aw_len       (vif.ds_aw_len),
      .ds_w_valid      (vif.ds_w_valid),
      .ds_w_ready      (vif.ds_w_ready),
      .ds_w_data       (vif.ds_w_data),
      .ds_w_strb       (vif.ds_w_strb),
      .ds_w_last       (vif.ds_w_last),
      .ds_b_valid      (vif.ds_b_valid),
      .ds_b_ready      (vif.ds_b_ready),
      .ds_b_id         (vif.ds_b_id),
      .ds_b_resp       (vif.ds_b_resp),
      .ds_done_valid   (ds_done_valid),
      .ds_done_ready   (ds_done_ready),
      .ds_done_ctx     (ds_done_ctx),
      .ds_done_status  (ds_done_status),
      .qm_abort_valid  (vif.qm_abort_valid),
      .qm_abort_tag    (vif.qm_abort_tag),
      // no rebuild engine in this testbench
      .xr_member_vec   ({NUM_TAGS{1'b0}}),
      .da_valid        (),
      .da_sec          (),
      .da_word         (),
      .da_data         (),
      .xo_valid        (1'b0),
      .xo_ready        (),
      .xo_tag          ({$clog2(NUM_TAGS) {1'b0}}),
      .xo_cw           (3'd0),
      .xo_ctx          ({$clog2(BUF_SLOTS) {1'b0}}),
      .xo_rreq_valid   (),
      .xo_rreq_ready   (1'b0),
      .xo_rreq_ctx     (),
      .xo_rreq_word    (),
      .xo_rreq_len     (),
      .xo_rdat_valid   (1'b0),
      .xo_rdat_ready   (),
      .xo_rdat_data    ({AXI_DW{1'b0}}),
      .xo_rdat_last    (1'b0),
      .xo_done_valid   (),
      .xo_done_ready   (1'b0),
      .xo_done_ctx     (),
      .xo_done_status  ()
  );

  bnf_ldpc_soft #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .NUM_CODES(NUM_CODES),
      .AXI_DW   (AXI_DW),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_soft (
      .clk           (vif.clk),
      .rst_n         (vif.rst_n),
      .ctab_wr_valid (vif.ctab_wr_valid),
      .ctab_wr_code  (vif.ctab_wr_code),
      .ctab_wr_addr  (vif.ctab_wr_addr),
      .ctab_wr_data  (vif.ctab_wr_data),
      .ctab_hold     ('0),
      .sc_code_busy  (vif.sc_code_busy),
      .sc_job_valid  (vif.sc_job_valid),
      .sc_job_ready  (vif.sc_job_ready),
      .sc_job_soft   (vif.sc_job_soft),
      .sc_job_slot0  (vif.sc_job_slot0),
      .sc_job_slot1  (vif.sc_job_slot1),
      .sc_job_slot2  (vif.sc_job_slot2),
      .sc_job_code   (vif.sc_job_code),
      .sc_pair_valid (vif.sc_pair_valid),
      .sc_pair_n_b   (vif.sc_pair_n_b),
      .ms_pair_take  (vif.ms_job_valid && vif.ms_job_ready),
      .sc0_rreq_valid(sc_rreq_valid[0]),
      .sc0_rreq_ready(sc_rreq_ready[0]),
      .sc0_rreq_slot (sc_rreq_slot[0]),
      .sc0_rreq_word (sc_rreq_word[0]),
      .sc0_rreq_len  (sc_rreq_len[0]),
      .sc0_rdat_valid(sc_rdat_valid[0]),
      .sc0_rdat_ready(sc_rdat_ready[0]),
      .sc0_rdat_data (sc_rdat_data[0]),
      .sc0_rdat_last (sc_rdat_last[0]),
      .sc1_rreq_valid(sc_rreq_valid[1]),
      .sc1_rreq_ready(sc_rreq_ready[1]),
      .sc1_rreq_slot (sc_rreq_slot[1]),
      .sc1_rreq_word (sc_rreq_word[1]),
      .sc1_rreq_len  (sc_rreq_len[1]),
      .sc1_rdat_valid(sc_rdat_valid[1]),
      .sc1_rdat_ready(sc_rdat_ready[1]),
      .sc1_rdat_data (sc_rdat_data[1]),
      .sc1_rdat_last (sc_rdat_last[1]),
      .sc2_rreq_valid(sc_rreq_valid[2]),
      .sc2_rreq_ready(sc_rreq_ready[2]),
      .sc2_rreq_slot (sc_rreq_slot[2]),
      .sc2_rreq_word (sc_rreq_word[2]),
      .sc2_rreq_len  (sc_rreq_len[2]),
      .sc2_rdat_valid(sc_rdat_valid[2]),
      .sc2_rdat_ready(sc_rdat_ready[2]),
      .sc2_rdat_data (sc_rdat_data[2]),
      .sc2_rdat_last (sc_rdat_last[2]),
      .sc_llr_valid  (vif.sc_llr_valid),
      .sc_llr_ready  (vif.sc_llr_ready),
      .sc_llr_data   (vif.sc_llr_data),
      .sc_llr_last   (vif.sc_llr_last),
      .cfg_soft_llr  (vif.cfg_soft_llr)
  );

  bnf_rcv #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .NUM_BF     (NUM_BF),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_rcv (
      .clk              (vif.clk),
      .rst_n            (vif.rst_n),
      .ph_cw_valid      (vif.ph_cw_valid),
      .ph_cw_ready      (vif.ph_cw_ready),
      .ph_cw_tag        (vif.ph_cw_tag),
      .ph_cw_slot       (vif.ph_cw_slot),
      .ph_cw_cw         (vif.ph_cw_cw),
      .ph_cw_code       (vif.ph_cw_code),
      .ph_cw_rctx       (vif.ph_cw_rctx),
      .ph_cw_rctx_vld   (vif.ph_cw_rctx_vld),
      .ph_cw_row        (vif.ph_cw_row),
      .ph_cw_ce         (vif.ph_cw_ce),
      .bf_job_valid     (vif.bf_job_valid),
      .bf_job_ready     (vif.bf_job_ready),
      .bf_job_slot      (vif.bf_job_slot),
      .bf_job_code      (vif.bf_job_code),
      .bf_job_ctx       (vif.bf_job_ctx),
      .bf_res_valid     (vif.bf_res_valid),
      .bf_res_ready     (vif.bf_res_ready),
      .bf_res_ctx       (vif.bf_res_ctx),
      .bf_res_ok        (vif.bf_res_ok),
      .bf_res_abort     (vif.bf_res_abort),
      .rc_cx_aborted    (vif.rc_cx_aborted),
      .bf_res_iter      (vif.bf_res_iter),
      .bf_res_flips     (vif.bf_res_flips),
      .sc_job_valid     (vif.sc_job_valid),
      .sc_job_ready     (vif.sc_job_ready),
      .sc_job_soft      (vif.sc_job_soft),
      .sc_job_slot0     (vif.sc_job_slot0),
      .sc_job_slot1     (vif.sc_job_slot1),
      .sc_job_slot2     (vif.sc_job_slot2),
      .sc_job_code      (vif.sc_job_code),
      .ms_job_valid     (vif.ms_job_valid),
      .ms_job_ready     (vif.ms_job_ready),
      .ms_job_soft      (vif.ms_job_soft),
      .ms_job_wb_slot   (vif.ms_job_wb_slot),
      .ms_job_code      (vif.ms_job_code),
      .ms_job_ctx       (vif.ms_job_ctx),
      .ms_res_valid     (vif.ms_res_valid),
      .ms_res_ready     (vif.ms_res_ready),
      .ms_res_ctx       (vif.ms_res_ctx),
      .ms_res_ok        (vif.ms_res_ok),
      .ms_res_abort     (vif.ms_res_abort),
      .ms_res_iter      (vif.ms_res_iter),
      .rc_rd_valid      (vif.rc_rd_valid),
      .rc_rd_ready      (vif.rc_rd_ready),
      .rc_rd_tag        (vif.rc_rd_tag),
      .rc_rd_ctx        (vif.rc_rd_ctx),
      .rc_rd_die        (vif.rc_rd_die),
      .rc_rd_row        (vif.rc_rd_row),
      .rc_rd_cw         (vif.rc_rd_cw),
      .rc_rd_code       (vif.rc_rd_code),
      .rc_rd_oset       (vif.rc_rd_oset),
      .rc_rd_soft       (vif.rc_rd_soft),
      .sd_rd_drop_valid (vif.sd_rd_drop_valid),
      .sd_rd_drop_ready (vif.sd_rd_drop_ready),
      .sd_rd_drop_ctx   (vif.sd_rd_drop_ctx),
      .sd_rd_drop_status(vif.sd_rd_drop_status),
      .rc_s2h_valid     (rc_s2h_valid),
      .rc_s2h_ready     (rc_s2h_ready),
      .rc_s2h_tag       (rc_s2h_tag),
      .rc_s2h_ctx       (rc_s2h_ctx),
      .rc_s2h_slot      (rc_s2h_slot),
      .rc_s2h_cw        (rc_s2h_cw),
      .ds_done_valid    (ds_done_valid),
      .ds_done_ready    (ds_done_ready),
      .ds_done_ctx      (ds_done_ctx),
      .ds_done_status   (ds_done_status),
      .rc_cw_valid      (vif.rc_cw_valid),
      .rc_cw_ready      (vif.rc_cw_ready),
      .rc_cw_tag        (vif.rc_cw_tag),
      .rc_cw_cw         (vif.rc_cw_cw),
      .rc_cw_status     (vif.rc_cw_status),
      .rc_cw_tier       (vif.rc_cw_tier),
      .rc_cw_iter       (vif.rc_cw_iter),
      .rc_cw_flips      (vif.rc_cw_flips),
      .rc_cw_retry      (vif.rc_cw_retry),
      .rc_cw_crc_err    (vif.rc_cw_crc_err),
      .rc_free_valid    (rc_free_valid),
      .rc_free_ready    (rc_free_ready),
      .rc_free_slot     (rc_free_slot),
      .qm_abort_valid   (vif.qm_abort_valid),
      .qm_abort_tag     (vif.qm_abort_tag),
      .cfg_retry_steps  (vif.cfg_retry_steps),
      .rc_ev_tier       (vif.rc_ev_tier),
      .rc_ev_uncorr     (vif.rc_ev_uncorr),
      // ports of units added beside this one, not used by this testbench
      .rc_rlt_upd_valid (),
      .rc_rlt_upd_die   (),
      .rc_rlt_upd_grp   (),
      .rc_rlt_upd_step  ()
  );

  // Clock: 10 ns; the agents drive at the falling edge and sample 4 ns later.
  initial vif.clk = 1'b0;
  always #5 vif.clk = ~vif.clk;

  initial begin
    bnf_bufrcv_smoke_pkg::bnf_sm_test test;
    test = new(vif, CFG_NAME);
    test.run();
  end
endmodule
