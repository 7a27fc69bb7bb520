// bnf_host_smoke_tb: smoke test of the host side: bnf_regs, bnf_axi_mst and bnf_qm
// wired as in bnf_top, with an APB driver, an AXI memory model and stand-ins for the die
// scheduler, the DMA and the recovery controller (bnf_hs_pkg). Prints one TEST PASSED or
// TEST FAILED line; a cycle watchdog fails the test on a hang.

module bnf_host_smoke_tb;

  import bnf_hs_cfg_pkg::*;
  import bnf_hs_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  bnf_hs_apb_if apb_if (.clk(clk));
  bnf_hs_axi_if axi_if (.clk(clk));
  bnf_hs_unit_if uif (.clk(clk));

  // Register file to queue manager
  logic                 cfg_enable;
  logic [          3:0] cfg_cw_per_page;
  logic [     4*64-1:0] cfg_sq_base;
  logic [     4*16-1:0] cfg_sq_size;
  logic [     4*16-1:0] cfg_sq_tail;
  logic [          3:0] rg_sq_db;
  logic [      4*8-1:0] cfg_sq_weight;
  logic [      4*8-1:0] cfg_sq_tag_resv;
  logic [     4*16-1:0] sts_sq_head;
  logic [         63:0] cfg_cq_base;
  logic [         15:0] cfg_cq_size;
  logic [         15:0] cfg_cq_head;
  logic                 rg_cq_db;
  logic [         15:0] sts_cq_tail;
  logic                 sts_cq_phase;
  logic [         14:0] sts_cq_lost;
  logic [         15:0] cfg_abort_cid;
  logic                 rg_abort_valid;
  logic                 sts_abort_busy;
  logic                 sts_abort_found;
  logic [NUM_CODES-1:0] rg_code_loaded;
  logic                 ev_cmpl;
  logic                 ev_fetch_err;
  logic                 ev_host_rd_err;
  logic                 ev_host_wr_err;
  logic                 ev_cpl_wr_err;
  logic                 ev_uncorr;
  logic                 ev_pe_fail;
  logic                 ev_timeout;
  logic                 ev_die_offline;
  logic                 ev_wcrc_err;
  logic                 ev_invalid;
  logic                 qm_log_valid;
  logic                 qm_log_ready;
  logic [        127:0] qm_log_data;
  logic                 qm_cnt_valid;
  logic [    DIE_W-1:0] qm_cnt_die;
  logic [          1:0] qm_cnt_kind;
  // Queue manager to AXI master
  logic                 qf_ar_valid;
  logic                 qf_ar_ready;
  logic [  AXI_IDW-1:0] qf_ar_id;
  logic [   AXI_AW-1:0] qf_ar_addr;
  logic [          7:0] qf_ar_len;
  logic                 qf_r_valid;
  logic                 qf_r_ready;
  logic [  AXI_IDW-1:0] qf_r_id;
  logic [   AXI_DW-1:0] qf_r_data;
  logic [          1:0] qf_r_resp;
  logic                 qf_r_last;
  logic                 qc_aw_valid;
  logic                 qc_aw_ready;
  logic [  AXI_IDW-1:0] qc_aw_id;
  logic [   AXI_AW-1:0] qc_aw_addr;
  logic [          7:0] qc_aw_len;
  logic                 qc_w_valid;
  logic                 qc_w_ready;
  logic [   AXI_DW-1:0] qc_w_data;
  logic [       SW-1:0] qc_w_strb;
  logic                 qc_w_last;
  logic                 qc_b_valid;
  logic                 qc_b_ready;
  logic [  AXI_IDW-1:0] qc_b_id;
  logic [          1:0] qc_b_resp;

  bnf_regs #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .AXI_DW     (AXI_DW),
      .NUM_BF     (NUM_BF),
      .CPC        (CPC),
      .Z_MAX      (Z_MAX),
      .BC_MAX     (BC_MAX),
      .BR_MAX     (BR_MAX),
      .NUM_CODES  (NUM_CODES),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .paddr               (apb_if.paddr),
      .psel                (apb_if.psel),
      .penable             (apb_if.penable),
      .pwrite              (apb_if.pwrite),
      .pwdata              (apb_if.pwdata),
      .pstrb               (apb_if.pstrb),
      .pprot               (apb_if.pprot),
      .prdata              (apb_if.prdata),
      .pready              (apb_if.pready),
      .pslverr             (apb_if.pslverr),
      .irq_cmpl            (uif.irq_cmpl),
      .irq_err             (uif.irq_err),
      .cfg_enable          (cfg_enable),
      .cfg_rand_en         (),
      .cfg_rand_seed       (),
      .cfg_cw_per_page     (cfg_cw_per_page),
      .cfg_pool_read_min   (),
      .sts_pool_free       (8'd77),
      .cfg_sq_base         (cfg_sq_base),
      .cfg_sq_size         (cfg_sq_size),
      .cfg_sq_tail         (cfg_sq_tail),
      .rg_sq_db            (rg_sq_db),
      .cfg_sq_weight       (cfg_sq_weight),
      .cfg_sq_tag_resv     (cfg_sq_tag_resv),
      .sts_sq_head         (sts_sq_head),
      .cfg_cq_base         (cfg_cq_base),
      .cfg_cq_size         (cfg_cq_size),
      .cfg_cq_head         (cfg_cq_head),
      .rg_cq_db            (rg_cq_db),
      .sts_cq_tail         (sts_cq_tail),
      .sts_cq_phase        (sts_cq_phase),
      .sts_cq_lost         (sts_cq_lost),
      .cfg_abort_cid       (cfg_abort_cid),
      .rg_abort_valid      (rg_abort_valid),
      .sts_abort_busy      (sts_abort_busy),
      .sts_abort_found     (sts_abort_found),
      .ev_cmpl             (ev_cmpl),
      .ev_fetch_err        (ev_fetch_err),
      .ev_host_rd_err      (ev_host_rd_err),
      .ev_host_wr_err      (ev_host_wr_err),
      .ev_cpl_wr_err       (ev_cpl_wr_err),
      .ev_uncorr           (ev_uncorr),
      .ev_pe_fail          (ev_pe_fail),
      .ev_timeout          (ev_timeout),
      .ev_die_offline      (ev_die_offline),
      .ev_wcrc_err         (ev_wcrc_err),
      .ev_invalid          (ev_invalid),
      .cfg_mp_en           (),
      .cfg_cache_en        (),
      .cfg_susp_en         (),
      .cfg_pair_hold       (),
      .cfg_age_limit       (),
      .cfg_susp_reads      (),
      .cfg_susp_time       (),
      .cfg_to_read         (),
      .cfg_to_prog         (),
      .cfg_to_erase        (),
      .cfg_to_other        (),
      .cfg_retry_max       (),
      .cfg_opc_suspend     (),
      .cfg_opc_resume      (),
      .cfg_feat_read_offset(),
      .cfg_stat_susp_bit   (),
      .cfg_t_wb            (),
      .cfg_t_whr           (),
      .cfg_t_adl           (),
      .cfg_t_ccs           (),
      .cfg_t_rhw           (),
      .cfg_t_rr            (),
      .cfg_t_feat          (),
      .cfg_t_rst           (),
      .cfg_t_susp          (),
      .cfg_poll_mode       (),
      .cfg_poll_interval   (),
      .cfg_bf_max_iter     (),
      .cfg_bf_thr_w        (),
      .cfg_bf_thr_t        (),
      .cfg_ms_max_iter     (),
      .cfg_ms_offset       (),
      .cfg_ms_hard_mag     (),
      .cfg_ms_soft_mag     (),
      .cfg_soft_llr        (),
      .cfg_retry_steps     (),
      .cfg_soft_set        (),
      .cfg_retry_set       (),
      .ctab_wr_valid       (uif.ctab_wr_valid),
      .ctab_wr_code        (uif.ctab_wr_code),
      .ctab_wr_addr        (uif.ctab_wr_addr),
      .ctab_wr_data        (uif.ctab_wr_data),
      .ctab_hold           (),
      .code_busy           (uif.code_busy),
      .code_reject         ('0),
      .rg_code_loaded      (rg_code_loaded),
      .qm_log_valid        (qm_log_valid),
      .qm_log_ready        (qm_log_ready),
      .qm_log_data         (qm_log_data),
      .rg_perf_clear       (uif.rg_perf_clear),
      .ph_perf_word        (uif.ph_perf_word),
      .ms_edges_used       (32'd0),
      .ms_edges_offered    (32'd0),
      .rc_ev_tier          (uif.rc_ev_tier),
      .rc_ev_uncorr        (uif.rc_ev_uncorr),
      .qm_cnt_valid        (qm_cnt_valid),
      .qm_cnt_die          (qm_cnt_die),
      .qm_cnt_kind         (qm_cnt_kind),
      .ph_pause            ('0),
      .sd_perf_susp_valid  (1'b0),
      .sd_perf_susp_die    ('0),
      .sd_perf_susp_cross  (1'b0),
      .cs_die_state        ('0),
      // ports of units added beside this one, not used by this testbench
      .cfg_bch_t           (),
      .cfg_bch_en          (),
      .sts_bch_queue       (3'd0),
      .ev_bch_nz           (1'b0),
      .ev_bch_corr         (1'b0),
      .ev_bch_fail         (1'b0),
      .ev_bch_nerr         (4'd0),
      .cfg_rlt_num         (),
      .cfg_rlt_tie_hi      (),
      .cfg_rlt_trk_en      (),
      .cfg_rlt_retry_upd   (),
      .cfg_rlt_set         (),
      .cfg_rlt_sel_die     (),
      .cfg_rlt_sel_grp     (),
      .rg_rlt_clr          (),
      .rg_rlt_trk_wr       (),
      .rg_rlt_trk_wdata    (),
      .sts_rlt_trk         ('0),
      .cfg_xor_en          (),
      .sts_xor_ctx_state   ('0),
      .sts_xor_err_cnt     ('0),
      .sts_xor_reb_cnt     ('0),
      .sts_xor_rb_busy     ('0)
  );

  bnf_qm #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .PREFETCH   (PREFETCH),
      .AXI_DW     (AXI_DW),
      .AXI_IDW    (AXI_IDW),
      .AXI_AW     (AXI_AW),
      .NUM_CODES  (NUM_CODES)
  ) u_qm (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_enable     (cfg_enable),
      .cfg_cw_per_page(cfg_cw_per_page),
      .cfg_sq_base    (cfg_sq_base),
      .cfg_sq_size    (cfg_sq_size),
      .cfg_sq_tail    (cfg_sq_tail),
      .cfg_sq_weight  (cfg_sq_weight),
      .cfg_sq_tag_resv(cfg_sq_tag_resv),
      .cfg_cq_base    (cfg_cq_base),
      .cfg_cq_size    (cfg_cq_size),
      .cfg_cq_head    (cfg_cq_head),
      .rg_abort_valid (rg_abort_valid),
      .cfg_abort_cid  (cfg_abort_cid),
      .rg_code_loaded (rg_code_loaded),
      .cfg_xor_en     (1'b0),
      .sts_sq_head    (sts_sq_head),
      .sts_cq_tail    (sts_cq_tail),
      .sts_cq_phase   (sts_cq_phase),
      .sts_cq_lost    (sts_cq_lost),
      .sts_abort_busy (sts_abort_busy),
      .sts_abort_found(sts_abort_found),
      .ev_cmpl        (ev_cmpl),
      .ev_fetch_err   (ev_fetch_err),
      .ev_host_rd_err (ev_host_rd_err),
      .ev_host_wr_err (ev_host_wr_err),
      .ev_cpl_wr_err  (ev_cpl_wr_err),
      .ev_uncorr      (ev_uncorr),
      .ev_pe_fail     (ev_pe_fail),
      .ev_timeout     (ev_timeout),
      .ev_die_offline (ev_die_offline),
      .ev_wcrc_err    (ev_wcrc_err),
      .ev_invalid     (ev_invalid),
      .qm_log_valid   (qm_log_valid),
      .qm_log_ready   (qm_log_ready),
      .qm_log_data    (qm_log_data),
      .qm_cnt_valid   (qm_cnt_valid),
      .qm_cnt_die     (qm_cnt_die),
      .qm_cnt_kind    (qm_cnt_kind),
      .qf_ar_valid    (qf_ar_valid),
      .qf_ar_ready    (qf_ar_ready),
      .qf_ar_id       (qf_ar_id),
      .qf_ar_addr     (qf_ar_addr),
      .qf_ar_len      (qf_ar_len),
      .qf_r_valid     (qf_r_valid),
      .qf_r_ready     (qf_r_ready),
      .qf_r_id        (qf_r_id),
      .qf_r_data      (qf_r_data),
      .qf_r_resp      (qf_r_resp),
      .qf_r_last      (qf_r_last),
      .qc_aw_valid    (qc_aw_valid),
      .qc_aw_ready    (qc_aw_ready),
      .qc_aw_id       (qc_aw_id),
      .qc_aw_addr     (qc_aw_addr),
      .qc_aw_len      (qc_aw_len),
      .qc_w_valid     (qc_w_valid),
      .qc_w_ready     (qc_w_ready),
      .qc_w_data      (qc_w_data),
      .qc_w_strb      (qc_w_strb),
      .qc_w_last      (qc_w_last),
      .qc_b_valid     (qc_b_valid),
      .qc_b_ready     (qc_b_ready),
      .qc_b_id        (qc_b_id),
      .qc_b_resp      (qc_b_resp),
      .qm_cmd_valid   (uif.qm_cmd_valid),
      .qm_cmd_ready   (uif.qm_cmd_ready),
      .qm_cmd_tag     (uif.qm_cmd_tag),
      .qm_cmd_ring    (uif.qm_cmd_ring),
      .qm_cmd_kind    (uif.qm_cmd_kind),
      .qm_cmd_die     (uif.qm_cmd_die),
      .qm_cmd_row     (uif.qm_cmd_row),
      .qm_cmd_cw_start(uif.qm_cmd_cw_start),
      .qm_cmd_cw_cnt  (uif.qm_cmd_cw_cnt),
      .qm_cmd_code    (uif.qm_cmd_code),
      .qm_cmd_faddr   (uif.qm_cmd_faddr),
      .qm_cmd_fdata   (uif.qm_cmd_fdata),
      .qm_cmd_nopair  (uif.qm_cmd_nopair),
      .qm_cmd_nocache (uif.qm_cmd_nocache),
      .sd_done_valid  (uif.sd_done_valid),
      .sd_done_ready  (uif.sd_done_ready),
      .sd_done_tag    (uif.sd_done_tag),
      .sd_done_status (uif.sd_done_status),
      .sd_done_data   (uif.sd_done_data),
      .qm_h2s_valid   (uif.qm_h2s_valid),
      .qm_h2s_ready   (uif.qm_h2s_ready),
      .qm_h2s_tag     (uif.qm_h2s_tag),
      .qm_h2s_daddr   (uif.qm_h2s_daddr),
      .qm_h2s_maddr   (uif.qm_h2s_maddr),
      .qm_h2s_cw_cnt  (uif.qm_h2s_cw_cnt),
      .qm_h2s_code    (uif.qm_h2s_code),
      .qm_h2s_xmode   (),
      .qm_h2s_xctx    (),
      .qm_h2s_xcnt    (),
      .ds_tt_tag      (uif.ds_tt_tag),
      .qm_tt_daddr    (uif.qm_tt_daddr),
      .qm_tt_maddr    (uif.qm_tt_maddr),
      .qm_tt_cw_start (uif.qm_tt_cw_start),
      .qm_tt_aborted  (uif.qm_tt_aborted),
      .rc_cw_valid    (uif.rc_cw_valid),
      .rc_cw_ready    (uif.rc_cw_ready),
      .rc_cw_tag      (uif.rc_cw_tag),
      .rc_cw_cw       (uif.rc_cw_cw),
      .rc_cw_status   (uif.rc_cw_status),
      .rc_cw_tier     (uif.rc_cw_tier),
      .rc_cw_iter     (uif.rc_cw_iter),
      .rc_cw_flips    (uif.rc_cw_flips),
      .rc_cw_retry    (uif.rc_cw_retry),
      .rc_cw_crc_err  (uif.rc_cw_crc_err),
      .rc_cw_bch      (1'b0),
      .qm_abort_valid (uif.qm_abort_valid),
      .qm_abort_tag   (uif.qm_abort_tag),
      // no rebuild engine in this testbench
      .rj_valid       (),
      .rj_full        (1'b0),
      .rj_tag         (),
      .rj_ring        (),
      .rj_cws         (),
      .rj_cwc         (),
      .rj_len         (),
      .rj_list        (),
      .rj_nopair      (),
      .rj_nocache     (),
      .mr_valid       (1'b0),
      .mr_take        (),
      .mr_tag         (),
      .mr_ring        (2'd0),
      .mr_die         (8'd0),
      .mr_row         (20'd0),
      .mr_cws         (3'd0),
      .mr_cwc         (4'd0),
      .mr_code        (2'd0),
      .mr_nopair      (1'b0),
      .mr_nocache     (1'b0),
      .xr_member_vec  ({NUM_TAGS{1'b0}}),
      .xr_rb_vec      ({NUM_TAGS{1'b0}}),
      .xr_midx        (8'd0),
      .qm_ab_aborted  (),
      .qm_pc_open     (),
      .xa_valid       (1'b0),
      .xa_ready       (),
      .xa_tag         ({$clog2(NUM_TAGS) {1'b0}}),
      .mc_valid       (),
      .mc_tag         (),
      .mc_status      (),
      .mc_word1       (),
      .rc_taken       (),
      .rc_status      (),
      .xd_valid       (1'b0),
      .xd_ready       (),
      .xd_tag         ({$clog2(NUM_TAGS) {1'b0}}),
      .xd_status      (8'd0),
      .xc_valid       (1'b0),
      .xc_ready       (),
      .xc_tag         ({$clog2(NUM_TAGS) {1'b0}}),
      .xc_cw          (3'd0),
      .xc_status      (8'd0),
      .xc_tier        (3'd0),
      .xc_iter        (6'd0),
      .xc_flips       (16'd0),
      .xc_retry       (4'd0),
      .xc_crc         (1'b0)
  );

  bnf_axi_mst #(
      .AXI_DW (AXI_DW),
      .AXI_IDW(AXI_IDW),
      .AXI_AW (AXI_AW)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .qf_ar_valid  (qf_ar_valid),
      .qf_ar_ready  (qf_ar_ready),
      .qf_ar_id     (qf_ar_id),
      .qf_ar_addr   (qf_ar_addr),
      .qf_ar_len    (qf_ar_len),
      .qf_r_valid   (qf_r_valid),
      .qf_r_ready   (qf_r_ready),
      .qf_r_id      (qf_r_id),
      .qf_r_data    (qf_r_data),
      .qf_r_resp    (qf_r_resp),
      .qf_r_last    (qf_r_last),
      .dh_ar_valid  (uif.dh_ar_valid),
      .dh_ar_ready  (uif.dh_ar_ready),
      .dh_ar_id     (uif.dh_ar_id),
      .dh_ar_addr   (uif.dh_ar_addr),
      .dh_ar_len    (uif.dh_ar_len),
      .dh_r_valid   (uif.dh_r_valid),
      .dh_r_ready   (uif.dh_r_ready),
      .dh_r_id      (uif.dh_r_id),
      .dh_r_data    (uif.dh_r_data),
      .dh_r_resp    (uif.dh_r_resp),
      .dh_r_last    (uif.dh_r_last),
      .qc_aw_valid  (qc_aw_valid),
      .qc_aw_ready  (qc_aw_ready),
      .qc_aw_id     (qc_aw_id),
      .qc_aw_addr   (qc_aw_addr),
      .qc_aw_len    (qc_aw_len),
      .qc_w_valid   (qc_w_valid),
      .qc_w_ready   (qc_w_ready),
      .qc_w_data    (qc_w_data),
      .qc_w_strb    (qc_w_strb),
      .qc_w_last    (qc_w_last),
      .qc_b_valid   (qc_b_valid),
      .qc_b_ready   (qc_b_ready),
      .qc_b_id      (qc_b_id),
      .qc_b_resp    (qc_b_resp),
      .ds_aw_valid  (uif.ds_aw_valid),
      .ds_aw_ready  (uif.ds_aw_ready),
      .ds_aw_id     (uif.ds_aw_id),
      .ds_aw_addr   (uif.ds_aw_addr),
      .ds_aw_len    (uif.ds_aw_len),
      .ds_w_valid   (uif.ds_w_valid),
      .ds_w_ready   (uif.ds_w_ready),
      .ds_w_data    (uif.ds_w_data),
      .ds_w_strb    (uif.ds_w_strb),
      .ds_w_last    (uif.ds_w_last),
      .ds_b_valid   (uif.ds_b_valid),
      .ds_b_ready   (uif.ds_b_ready),
      .ds_b_id      (uif.ds_b_id),
      .ds_b_resp    (uif.ds_b_resp),
      .m_axi_awid   (axi_if.awid),
      .m_axi_awaddr (axi_if.awaddr),
      .m_axi_awlen  (axi_if.awlen),
      .m_axi_awsize (axi_if.awsize),
      .m_axi_awburst(axi_if.awburst),
      .m_axi_awcache(axi_if.awcache),
      .m_axi_awprot (axi_if.awprot),
      .m_axi_awvalid(axi_if.awvalid),
      .m_axi_awready(axi_if.awready),
      .m_axi_wdata  (axi_if.wdata),
      .m_axi_wstrb  (axi_if.wstrb),
      .m_axi_wlast  (axi_if.wlast),
      .m_axi_wvalid (axi_if.wvalid),
      .m_axi_wready (axi_if.wready),
      .m_axi_bid    (axi_if.bid),
      .m_axi_bresp  (axi_if.bresp),
      .m_axi_bvalid (axi_if.bvalid),
      .m_axi_bready (axi_if.bready),
      .m_axi_arid   (axi_if.arid),
      .m_axi_araddr (axi_if.araddr),
      .m_axi_arlen  (axi_if.arlen),
      .m_axi_arsize (axi_if.arsize),
      .m_axi_arburst(axi_if.arburst),
      .m_axi_arcache(axi_if.arcache),
      .m_axi_arprot (axi_if.arprot),
      .m_axi_arvalid(axi_if.arvalid),
      .m_axi_arready(axi_if.arready),
      .m_axi_rid    (axi_if.rid),
      .m_axi_rdata  (axi_if.rdata),
      .m_axi_rresp  (axi_if.rresp),
      .m_axi_rlast  (axi_if.rlast),
      .m_axi_rvalid (axi_if.rvalid),
      .m_axi_rready (axi_if.rready)
  );

  // Stimulus inputs of the register file that the test does not use.
  initial begin
    uif.code_busy    = '0;
    uif.ph_perf_word = '0;
    uif.rc_ev_tier   = '0;
    uif.rc_ev_uncorr = 1'b0;
  end

  longint unsigned n_cycles;

  // Watchdog
  initial begin
    n_cycles = 0;
    forever begin
      @(posedge clk);
      n_cycles++;
      if (n_cycles > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: %s: watchdog after %0d cycles", TEST_NAME, WATCHDOG_CYCLES);
        $fatal(1, "test failed");
      end
    end
  end

  // The class handles are local to this block, so the module's C++ model does not depend on
  // the class declarations.
  initial begin : p_test
    bnf_hs_apb_drv   apb;
    bnf_hs_axi_mem   mem;
    bnf_hs_unit_stub stub;
    bnf_hs_dma_req   dma;
    bnf_hs_test      test;
    string           why;
    apb  = new(apb_if);
    mem  = new(axi_if);
    stub = new(uif);
    dma  = new(uif);
    test = new(apb, mem, stub, dma);
    apb.idle();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    mem.run();
    stub.run();
    dma.run();
    // The free list fills one tag per cycle after reset.
    repeat (NUM_TAGS + 4) @(negedge clk);
    test.run();
    repeat (50) @(negedge clk);
    $display("%s: %0d cycles, %0d commands to the scheduler, %0d completions checked,", TEST_NAME,
             n_cycles, stub.n_cmds, test.exp_q.size());
    $display("%s: %0d AXI read and %0d write bursts, %0d DMA read beats checked", TEST_NAME,
             mem.n_rd_bursts, mem.n_wr_bursts, dma.n_r_beats);
    if (SW == 8) begin
      $display("%s: %0d completion entries written phase half last", TEST_NAME, mem.n_cpl_split);
    end
    why = "";
    if (bnf_chk_pkg::chk_errors != 0) why = {"checker: ", bnf_chk_pkg::chk_first_msg};
    else if (SW == 8 && mem.n_cpl_split == 0) why = "no completion entry written in two halves";
    else if (test.errors != 0) why = test.first_error;
    else if (stub.errors != 0) why = stub.first_error;
    else if (dma.errors != 0) why = dma.first_error;
    if (why == "") begin
      $display("TEST PASSED: %s", TEST_NAME);
      $finish(0);
    end else begin
      $display("TEST FAILED: %s: %s", TEST_NAME, why);
      $fatal(1, "test failed");
    end
  end

endmodule
