// bnf_qm: queue manager of Basalt-NFC.
//
// Function: fetches descriptors from four submission rings into a prefetch buffer
//   (bnf_qm_fetch), allocates a tag per descriptor and decodes and validates it
//   (bnf_qm_intake), records it in the tag table (bnf_qm_ttab), sends valid commands to the die
//   scheduler and program staging jobs to the DMA (bnf_qm_disp), tracks the pieces of every
//   command (bnf_qm_piece), aborts by command id (bnf_qm_abort) and writes completions out of
//   order into the completion ring (bnf_qm_cpl). Rebuild reads go to the XOR rebuild engine
//   (rj_*), whose member reads take tags through the intake (mr_*), complete to the engine
//   (mc_*) and are aborted by tag (xa_*); the engine's reports of the rebuild tag (xd_*, xc_*)
//   share the piece tracker's inputs with the scheduler's and the recovery controller's, ahead
//   of them. Ports and formats: the Interfaces page; the microarchitecture: the Queue manager
//   page.
// Latency: a descriptor arrives in the prefetch buffer about 20 cycles after its doorbell plus
//   the AXI read latency; its way to qm_cmd_* and a command's way from its last piece report
//   to the completion write: the Queue manager page, "Latency and throughput".
// Handshakes: valid/ready on every unit interface; qm_abort_*, ev_* and qm_cnt_* are pulses.
`include "bnf_assert.vh"

module bnf_qm #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer PREFETCH    = 8,
    parameter integer AXI_DW      = 128,
    parameter integer AXI_IDW     = 4,
    parameter integer AXI_AW      = 48,
    parameter integer NUM_CODES   = 4,
    parameter integer XOR_CTX     = 4
) (
    // clock and reset
    input  wire                                  clk,
    input  wire                                  rst_n,
    // configuration from the register file (ring r in [r*W +: W])
    input  wire                                  cfg_enable,
    input  wire [                           3:0] cfg_cw_per_page,
    input  wire [                      4*64-1:0] cfg_sq_base,
    input  wire [                      4*16-1:0] cfg_sq_size,
    input  wire [                      4*16-1:0] cfg_sq_tail,
    input  wire [                       4*8-1:0] cfg_sq_weight,
    input  wire [                       4*8-1:0] cfg_sq_tag_resv,
    input  wire [                          63:0] cfg_cq_base,
    input  wire [                          15:0] cfg_cq_size,
    input  wire [                          15:0] cfg_cq_head,
    input  wire                                  rg_abort_valid,
    input  wire [                          15:0] cfg_abort_cid,
    input  wire [                 NUM_CODES-1:0] rg_code_loaded,
    input  wire                                  cfg_xor_en,
    // status to the register file
    output wire [                      4*16-1:0] sts_sq_head,
    output wire [                          15:0] sts_cq_tail,
    output wire                                  sts_cq_phase,
    output wire [                          14:0] sts_cq_lost,
    output wire                                  sts_abort_busy,
    output wire                                  sts_abort_found,
    // event pulses to the register file
    output wire                                  ev_cmpl,
    output wire                                  ev_fetch_err,
    output wire                                  ev_host_rd_err,
    output wire                                  ev_host_wr_err,
    output wire                                  ev_cpl_wr_err,
    output wire                                  ev_uncorr,
    output wire                                  ev_pe_fail,
    output wire                                  ev_timeout,
    output wire                                  ev_die_offline,
    output wire                                  ev_wcrc_err,
    output wire                                  ev_invalid,
    // error log and per-die counters
    output wire                                  qm_log_valid,
    input  wire                                  qm_log_ready,
    output wire [                         127:0] qm_log_data,
    output wire                                  qm_cnt_valid,
    output wire [$clog2(NUM_CH*DIES_PER_CH)-1:0] qm_cnt_die,
    output wire [                           1:0] qm_cnt_kind,
    // qf: descriptor fetch read requester of the AXI master
    output wire                                  qf_ar_valid,
    input  wire                                  qf_ar_ready,
    output wire [                   AXI_IDW-1:0] qf_ar_id,
    output wire [                    AXI_AW-1:0] qf_ar_addr,
    output wire [                           7:0] qf_ar_len,
    input  wire                                  qf_r_valid,
    output wire                                  qf_r_ready,
    input  wire [                   AXI_IDW-1:0] qf_r_id,
    input  wire [                    AXI_DW-1:0] qf_r_data,
    input  wire [                           1:0] qf_r_resp,
    input  wire                                  qf_r_last,
    // qc: completion write requester of the AXI master
    output wire                                  qc_aw_valid,
    input  wire                                  qc_aw_ready,
    output wire [                   AXI_IDW-1:0] qc_aw_id,
    output wire [                    AXI_AW-1:0] qc_aw_addr,
    output wire [                           7:0] qc_aw_len,
    output wire                                  qc_w_valid,
    input  wire                                  qc_w_ready,
    output wire [                    AXI_DW-1:0] qc_w_data,
    output wire [                  AXI_DW/8-1:0] qc_w_strb,
    output wire                                  qc_w_last,
    input  wire                                  qc_b_valid,
    output wire                                  qc_b_ready,
    input  wire [                   AXI_IDW-1:0] qc_b_id,
    input  wire [                           1:0] qc_b_resp,
    // command to the die scheduler
    output wire                                  qm_cmd_valid,
    input  wire                                  qm_cmd_ready,
    output wire [          $clog2(NUM_TAGS)-1:0] qm_cmd_tag,
    output wire [                           1:0] qm_cmd_ring,
    output wire [                           3:0] qm_cmd_kind,
    output wire [$clog2(NUM_CH*DIES_PER_CH)-1:0] qm_cmd_die,
    output wire [                          19:0] qm_cmd_row,
    output wire [                           2:0] qm_cmd_cw_start,
    output wire [                           3:0] qm_cmd_cw_cnt,
    output wire [                           1:0] qm_cmd_code,
    output wire [                           7:0] qm_cmd_faddr,
    output wire [                          31:0] qm_cmd_fdata,
    output wire                                  qm_cmd_nopair,
    output wire                                  qm_cmd_nocache,
    // array operation done from the die scheduler
    input  wire                                  sd_done_valid,
    output wire                                  sd_done_ready,
    input  wire [          $clog2(NUM_TAGS)-1:0] sd_done_tag,
    input  wire [                           7:0] sd_done_status,
    input  wire [                          31:0] sd_done_data,
    // program staging job to the DMA
    output wire                                  qm_h2s_valid,
    input  wire                                  qm_h2s_ready,
    output wire [          $clog2(NUM_TAGS)-1:0] qm_h2s_tag,
    output wire [                    AXI_AW-1:0] qm_h2s_daddr,
    output wire [                    AXI_AW-1:0] qm_h2s_maddr,
    output wire [                           3:0] qm_h2s_cw_cnt,
    output wire [                           1:0] qm_h2s_code,
    output wire [                           1:0] qm_h2s_xmode,
    output wire [                           3:0] qm_h2s_xctx,
    output wire [                           4:0] qm_h2s_xcnt,
    // tag-table lookup by the DMA
    input  wire [          $clog2(NUM_TAGS)-1:0] ds_tt_tag,
    output wire [                    AXI_AW-1:0] qm_tt_daddr,
    output wire [                    AXI_AW-1:0] qm_tt_maddr,
    output wire [                           2:0] qm_tt_cw_start,
    output wire                                  qm_tt_aborted,
    // codeword report from the recovery controller
    input  wire                                  rc_cw_valid,
    output wire                                  rc_cw_ready,
    input  wire [          $clog2(NUM_TAGS)-1:0] rc_cw_tag,
    input  wire [                           2:0] rc_cw_cw,
    input  wire [                           7:0] rc_cw_status,
    input  wire [                           2:0] rc_cw_tier,
    input  wire [                           5:0] rc_cw_iter,
    input  wire [                          15:0] rc_cw_flips,
    input  wire [                           3:0] rc_cw_retry,
    input  wire                                  rc_cw_crc_err,
    input  wire                                  rc_cw_bch,
    // abort broadcast
    output wire                                  qm_abort_valid,
    output wire [          $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    // XOR rebuild engine: rebuild jobs
    output wire                                  rj_valid,
    input  wire                                  rj_full,
    output wire [          $clog2(NUM_TAGS)-1:0] rj_tag,
    output wire [                           1:0] rj_ring,
    output wire [                           2:0] rj_cws,
    output wire [                           3:0] rj_cwc,
    output wire [                           4:0] rj_len,
    output wire [                    AXI_AW-9:0] rj_list,
    output wire                                  rj_nopair,
    output wire                                  rj_nocache,
    // XOR rebuild engine: member reads
    input  wire                                  mr_valid,
    output wire                                  mr_take,
    output wire [          $clog2(NUM_TAGS)-1:0] mr_tag,
    input  wire [                           1:0] mr_ring,
    input  wire [                           7:0] mr_die,
    input  wire [                          19:0] mr_row,
    input  wire [                           2:0] mr_cws,
    input  wire [                           3:0] mr_cwc,
    input  wire [                           1:0] mr_code,
    input  wire                                  mr_nopair,
    input  wire                                  mr_nocache,
    input  wire [                  NUM_TAGS-1:0] xr_member_vec,
    input  wire [                  NUM_TAGS-1:0] xr_rb_vec,
    input  wire [                           7:0] xr_midx,
    output wire [                  NUM_TAGS-1:0] qm_ab_aborted,
    output wire [                  NUM_TAGS-1:0] qm_pc_open,
    input  wire                                  xa_valid,
    output wire                                  xa_ready,
    input  wire [          $clog2(NUM_TAGS)-1:0] xa_tag,
    output wire                                  mc_valid,
    output wire [          $clog2(NUM_TAGS)-1:0] mc_tag,
    output wire [                           7:0] mc_status,
    output wire [                          31:0] mc_word1,
    output wire                                  rc_taken,
    output wire [                           7:0] rc_status,
    // XOR rebuild engine: reports of the rebuild tag
    input  wire                                  xd_valid,
    output wire                                  xd_ready,
    input  wire [          $clog2(NUM_TAGS)-1:0] xd_tag,
    input  wire [                           7:0] xd_status,
    input  wire                                  xc_valid,
    output wire                                  xc_ready,
    input  wire [          $clog2(NUM_TAGS)-1:0] xc_tag,
    input  wire [                           2:0] xc_cw,
    input  wire [                           7:0] xc_status,
    input  wire [                           2:0] xc_tier,
    input  wire [                           5:0] xc_iter,
    input  wire [                          15:0] xc_flips,
    input  wire [                           3:0] xc_retry,
    input  wire                                  xc_crc
);

  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DIE_W = $clog2(NUM_CH * DIES_PER_CH);
  localparam integer UB_W = $clog2(256 / AXI_DW);

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && NUM_TAGS <= 256 && (1 << TAG_W) == NUM_TAGS)
  `BNF_ELAB_CHECK(g_chk_idw, AXI_IDW == 4)
  `BNF_ELAB_CHECK(g_chk_dies, NUM_CH * DIES_PER_CH >= 2 && NUM_CH * DIES_PER_CH <= 255)

  // Prefetch buffer
  wire [               3:0] pf_avail;
  wire [               3:0] pf_err;
  wire [               3:0] pf_rsv;
  wire [          4*17-1:0] pf_x_w8;
  wire [               3:0] pf_x_lnz;
  wire [          4*16-1:0] pf_slot;
  wire [  4*(AXI_AW-8)-1:0] pf_x_la;
  wire [               3:0] pf_x_lbad;
  wire [               3:0] pf_prog;
  wire                      dp_stg_full;
  wire                      pf_rd_en;
  wire [               1:0] pf_rd_ring;
  wire [          UB_W-1:0] pf_rd_beat;
  wire [        AXI_DW-1:0] pf_rd_data;
  wire                      pf_pop;
  wire [               1:0] pf_pop_ring;
  // Tag table write
  wire                      tw_valid;
  wire [         TAG_W-1:0] tw_tag;
  wire [              15:0] tw_cid;
  wire [               1:0] tw_ring;
  wire [              15:0] tw_slot;
  wire [              15:0] tw_head;
  wire [              19:0] tw_row;
  wire [               7:0] tw_die;
  wire [               2:0] tw_cw_start;
  wire [               3:0] tw_cw_expect;
  wire [        AXI_AW-1:0] tw_daddr;
  wire [        AXI_AW-1:0] tw_maddr;
  wire [               7:0] tw_status;
  wire                      tw_immediate;
  // Dispatch push
  wire                      dp_valid;
  wire                      dp_ready;
  wire [               3:0] dp_kind;
  wire                      dp_is_prog;
  wire [               3:0] dp_cw_cnt;
  wire [               1:0] dp_code;
  wire [               7:0] dp_faddr;
  wire [              31:0] dp_fdata;
  wire                      dp_nopair;
  wire                      dp_nocache;
  wire [              10:0] dp_xor;
  // Forced completion, abort marks, open tags
  wire                      fc_valid;
  wire                      fc_ready;
  wire [         TAG_W-1:0] fc_tag;
  wire [      NUM_TAGS-1:0] ab_aborted;
  wire [      NUM_TAGS-1:0] pc_open;
  wire                      pc_done_valid;
  wire [         TAG_W-1:0] pc_done_tag;
  wire [    NUM_TAGS*3-1:0] tt_cws_vec;
  wire [NUM_TAGS*DIE_W-1:0] tt_die_vec;
  // Completion queue and reads
  wire                      cq_valid;
  wire                      cq_ready;
  wire [         TAG_W-1:0] cq_tag;
  wire                      cr_en;
  wire [         TAG_W-1:0] cr_tag;
  wire [              15:0] cr_cid;
  wire [               1:0] cr_ring;
  wire [              15:0] cr_slot;
  wire [              15:0] cr_head;
  wire [              19:0] cr_row;
  wire [               7:0] cr_die;
  wire [               7:0] pr_status;
  wire [              31:0] pr_word1;
  wire [               7:0] pr_mask;
  wire                      pr_is_read;
  // Tag free
  wire                      fr_valid;
  wire [         TAG_W-1:0] fr_tag;
  wire [               1:0] fr_ring;
  wire                      fr_member;
  // Piece-tracker inputs shared with the rebuild engine (the engine's reports go first)
  wire                      pm_sd_valid;
  wire                      pm_sd_ready;
  wire                      pm_cw_valid;
  wire                      pm_cw_ready;

  assign pm_sd_valid   = xd_valid || sd_done_valid;
  assign xd_ready      = pm_sd_ready && xd_valid;
  assign sd_done_ready = pm_sd_ready && !xd_valid;
  assign pm_cw_valid   = xc_valid || rc_cw_valid;
  assign xc_ready      = pm_cw_ready && xc_valid;
  assign rc_cw_ready   = pm_cw_ready && !xc_valid;
  // The rebuild job's other fields are those of the tag-table write it comes with.
  assign rj_tag        = tw_tag;
  assign rj_ring       = tw_ring;
  assign rj_cws        = tw_cw_start;
  assign rj_cwc        = dp_cw_cnt;
  assign rj_nopair     = dp_nopair;
  assign rj_nocache    = dp_nocache;
  assign qm_ab_aborted = ab_aborted;
  assign qm_pc_open    = pc_open;

  bnf_qm_fetch #(
      .PREFETCH(PREFETCH),
      .AXI_DW  (AXI_DW),
      .AXI_AW  (AXI_AW),
      .AXI_IDW (AXI_IDW)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_enable   (cfg_enable),
      .cfg_sq_base  (cfg_sq_base),
      .cfg_sq_size  (cfg_sq_size),
      .cfg_sq_tail  (cfg_sq_tail),
      .cfg_sq_weight(cfg_sq_weight),
      .sts_sq_head  (sts_sq_head),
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
      .pf_avail     (pf_avail),
      .pf_err       (pf_err),
      .pf_rsv       (pf_rsv),
      .pf_x_w8      (pf_x_w8),
      .pf_x_lnz     (pf_x_lnz),
      .pf_x_la      (pf_x_la),
      .pf_x_lbad    (pf_x_lbad),
      .pf_prog      (pf_prog),
      .pf_slot      (pf_slot),
      .pf_rd_en     (pf_rd_en),
      .pf_rd_ring   (pf_rd_ring),
      .pf_rd_beat   (pf_rd_beat),
      .pf_rd_data   (pf_rd_data),
      .pf_pop       (pf_pop),
      .pf_pop_ring  (pf_pop_ring)
  );

  bnf_qm_intake #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .AXI_DW     (AXI_DW),
      .AXI_AW     (AXI_AW),
      .NUM_CODES  (NUM_CODES),
      .XOR_CTX    (XOR_CTX)
  ) u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_sq_weight  (cfg_sq_weight),
      .cfg_sq_tag_resv(cfg_sq_tag_resv),
      .cfg_sq_size    (cfg_sq_size),
      .cfg_cw_per_page(cfg_cw_per_page),
      .rg_code_loaded (rg_code_loaded),
      .cfg_xor_en     (cfg_xor_en),
      .pf_avail       (pf_avail),
      .pf_err         (pf_err),
      .pf_rsv         (pf_rsv),
      .pf_x_w8        (pf_x_w8),
      .pf_x_lnz       (pf_x_lnz),
      .pf_x_la        (pf_x_la),
      .pf_x_lbad      (pf_x_lbad),
      .pf_prog        (pf_prog),
      .pf_slot        (pf_slot),
      .pf_rd_en       (pf_rd_en),
      .pf_rd_ring     (pf_rd_ring),
      .pf_rd_beat     (pf_rd_beat),
      .pf_rd_data     (pf_rd_data),
      .pf_pop         (pf_pop),
      .pf_pop_ring    (pf_pop_ring),
      .rj_valid       (rj_valid),
      .rj_full        (rj_full),
      .rj_len         (rj_len),
      .rj_list        (rj_list),
      .mr_valid       (mr_valid),
      .mr_take        (mr_take),
      .mr_tag         (mr_tag),
      .mr_ring        (mr_ring),
      .mr_die         (mr_die),
      .mr_row         (mr_row),
      .mr_cws         (mr_cws),
      .mr_cwc         (mr_cwc),
      .mr_code        (mr_code),
      .mr_nopair      (mr_nopair),
      .mr_nocache     (mr_nocache),
      .xr_rb_vec      (xr_rb_vec),
      .fr_valid       (fr_valid),
      .fr_tag         (fr_tag),
      .fr_ring        (fr_ring),
      .fr_member      (fr_member),
      .tw_valid       (tw_valid),
      .tw_tag         (tw_tag),
      .tw_cid         (tw_cid),
      .tw_ring        (tw_ring),
      .tw_slot        (tw_slot),
      .tw_head        (tw_head),
      .tw_row         (tw_row),
      .tw_die         (tw_die),
      .tw_cw_start    (tw_cw_start),
      .tw_cw_expect   (tw_cw_expect),
      .tw_daddr       (tw_daddr),
      .tw_maddr       (tw_maddr),
      .tw_status      (tw_status),
      .tw_immediate   (tw_immediate),
      .dp_valid       (dp_valid),
      .dp_ready       (dp_ready),
      .dp_stg_full    (dp_stg_full),
      .dp_kind        (dp_kind),
      .dp_is_prog     (dp_is_prog),
      .dp_cw_cnt      (dp_cw_cnt),
      .dp_code        (dp_code),
      .dp_faddr       (dp_faddr),
      .dp_fdata       (dp_fdata),
      .dp_nopair      (dp_nopair),
      .dp_nocache     (dp_nocache),
      .dp_xor         (dp_xor)
  );

  bnf_qm_ttab #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .AXI_AW     (AXI_AW)
  ) u_ttab (
      .clk           (clk),
      .rst_n         (rst_n),
      .tw_valid      (tw_valid),
      .tw_tag        (tw_tag),
      .tw_cid        (tw_cid),
      .tw_ring       (tw_ring),
      .tw_slot       (tw_slot),
      .tw_head       (tw_head),
      .tw_row        (tw_row),
      .tw_die        (tw_die),
      .tw_cw_start   (tw_cw_start),
      .tw_daddr      (tw_daddr),
      .tw_maddr      (tw_maddr),
      .ds_tt_tag     (ds_tt_tag),
      .qm_tt_daddr   (qm_tt_daddr),
      .qm_tt_maddr   (qm_tt_maddr),
      .qm_tt_cw_start(qm_tt_cw_start),
      .qm_tt_aborted (qm_tt_aborted),
      .ab_aborted    (ab_aborted),
      .cr_en         (cr_en),
      .cr_tag        (cr_tag),
      .cr_cid        (cr_cid),
      .cr_ring       (cr_ring),
      .cr_slot       (cr_slot),
      .cr_head       (cr_head),
      .cr_row        (cr_row),
      .cr_die        (cr_die),
      .tt_cws_vec    (tt_cws_vec),
      .tt_die_vec    (tt_die_vec)
  );

  bnf_qm_disp #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .AXI_AW     (AXI_AW)
  ) u_disp (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_valid       (dp_valid),
      .dp_ready       (dp_ready),
      .dp_stg_full    (dp_stg_full),
      .dp_tag         (tw_tag),
      .dp_ring        (tw_ring),
      .dp_kind        (dp_kind),
      .dp_is_prog     (dp_is_prog),
      .dp_die         (tw_die[DIE_W-1:0]),
      .dp_row         (tw_row),
      .dp_cw_start    (tw_cw_start),
      .dp_cw_cnt      (dp_cw_cnt),
      .dp_code        (dp_code),
      .dp_faddr       (dp_faddr),
      .dp_fdata       (dp_fdata),
      .dp_nopair      (dp_nopair),
      .dp_nocache     (dp_nocache),
      .dp_xor         (dp_xor),
      .dp_daddr       (tw_daddr),
      .dp_maddr       (tw_maddr),
      .ab_aborted     (ab_aborted),
      .fc_valid       (fc_valid),
      .fc_ready       (fc_ready),
      .fc_tag         (fc_tag),
      .qm_cmd_valid   (qm_cmd_valid),
      .qm_cmd_ready   (qm_cmd_ready),
      .qm_cmd_tag     (qm_cmd_tag),
      .qm_cmd_ring    (qm_cmd_ring),
      .qm_cmd_kind    (qm_cmd_kind),
      .qm_cmd_die     (qm_cmd_die),
      .qm_cmd_row     (qm_cmd_row),
      .qm_cmd_cw_start(qm_cmd_cw_start),
      .qm_cmd_cw_cnt  (qm_cmd_cw_cnt),
      .qm_cmd_code    (qm_cmd_code),
      .qm_cmd_faddr   (qm_cmd_faddr),
      .qm_cmd_fdata   (qm_cmd_fdata),
      .qm_cmd_nopair  (qm_cmd_nopair),
      .qm_cmd_nocache (qm_cmd_nocache),
      .qm_h2s_valid   (qm_h2s_valid),
      .qm_h2s_ready   (qm_h2s_ready),
      .qm_h2s_tag     (qm_h2s_tag),
      .qm_h2s_daddr   (qm_h2s_daddr),
      .qm_h2s_maddr   (qm_h2s_maddr),
      .qm_h2s_cw_cnt  (qm_h2s_cw_cnt),
      .qm_h2s_code    (qm_h2s_code),
      .qm_h2s_xmode   (qm_h2s_xmode),
      .qm_h2s_xctx    (qm_h2s_xctx),
      .qm_h2s_xcnt    (qm_h2s_xcnt)
  );

  bnf_qm_piece #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS)
  ) u_piece (
      .clk           (clk),
      .rst_n         (rst_n),
      .tw_valid      (tw_valid),
      .tw_tag        (tw_tag),
      .tw_status     (tw_status),
      .tw_immediate  (tw_immediate),
      .tw_cw_expect  (tw_cw_expect),
      .fc_valid      (fc_valid),
      .fc_ready      (fc_ready),
      .fc_tag        (fc_tag),
      .sd_done_valid (pm_sd_valid),
      .sd_done_ready (pm_sd_ready),
      .sd_done_tag   (xd_valid ? xd_tag : sd_done_tag),
      .sd_done_status(xd_valid ? xd_status : sd_done_status),
      .sd_done_data  (xd_valid ? 32'd0 : sd_done_data),
      .rc_cw_valid   (pm_cw_valid),
      .rc_cw_ready   (pm_cw_ready),
      .rc_cw_tag     (xc_valid ? xc_tag : rc_cw_tag),
      .rc_cw_cw      (xc_valid ? xc_cw : rc_cw_cw),
      .rc_cw_status  (xc_valid ? xc_status : rc_cw_status),
      .rc_cw_tier    (xc_valid ? xc_tier : rc_cw_tier),
      .rc_cw_iter    (xc_valid ? xc_iter : rc_cw_iter),
      .rc_cw_flips   (xc_valid ? xc_flips : rc_cw_flips),
      .rc_cw_retry   (xc_valid ? xc_retry : rc_cw_retry),
      .rc_cw_crc_err (xc_valid ? xc_crc : rc_cw_crc_err),
      .rc_cw_bch     (xc_valid ? 1'b0 : rc_cw_bch),
      .xr_rb_vec     (xr_rb_vec),
      .tt_cws_vec    (tt_cws_vec),
      .tt_die_vec    (tt_die_vec),
      .pc_open       (pc_open),
      .pc_done_valid (pc_done_valid),
      .pc_done_tag   (pc_done_tag),
      .cq_valid      (cq_valid),
      .cq_ready      (cq_ready),
      .cq_tag        (cq_tag),
      .pr_en         (cr_en),
      .pr_tag        (cr_tag),
      .pr_status     (pr_status),
      .pr_word1      (pr_word1),
      .pr_mask       (pr_mask),
      .pr_is_read    (pr_is_read),
      .ev_fetch_err  (ev_fetch_err),
      .ev_invalid    (ev_invalid),
      .ev_host_rd_err(ev_host_rd_err),
      .ev_host_wr_err(ev_host_wr_err),
      .ev_uncorr     (ev_uncorr),
      .ev_pe_fail    (ev_pe_fail),
      .ev_timeout    (ev_timeout),
      .ev_die_offline(ev_die_offline),
      .ev_wcrc_err   (ev_wcrc_err),
      .qm_cnt_valid  (qm_cnt_valid),
      .qm_cnt_die    (qm_cnt_die),
      .qm_cnt_kind   (qm_cnt_kind)
  );

  bnf_qm_abort #(
      .NUM_TAGS(NUM_TAGS)
  ) u_abort (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_abort_valid (rg_abort_valid),
      .cfg_abort_cid  (cfg_abort_cid),
      .sts_abort_busy (sts_abort_busy),
      .sts_abort_found(sts_abort_found),
      .tw_valid       (tw_valid),
      .tw_tag         (tw_tag),
      .tw_cid         (tw_cid),
      .xr_member_vec  (xr_member_vec),
      .xa_valid       (xa_valid),
      .xa_ready       (xa_ready),
      .xa_tag         (xa_tag),
      .pc_open        (pc_open),
      .pc_done_valid  (pc_done_valid),
      .pc_done_tag    (pc_done_tag),
      .ab_aborted     (ab_aborted),
      .qm_abort_valid (qm_abort_valid),
      .qm_abort_tag   (qm_abort_tag)
  );

  bnf_qm_cpl #(
      .NUM_TAGS(NUM_TAGS),
      .AXI_DW  (AXI_DW),
      .AXI_AW  (AXI_AW),
      .AXI_IDW (AXI_IDW)
  ) u_cpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_cq_base  (cfg_cq_base),
      .cfg_cq_size  (cfg_cq_size),
      .cfg_cq_head  (cfg_cq_head),
      .sts_cq_tail  (sts_cq_tail),
      .sts_cq_phase (sts_cq_phase),
      .sts_cq_lost  (sts_cq_lost),
      .cq_valid     (cq_valid),
      .cq_ready     (cq_ready),
      .cq_tag       (cq_tag),
      .cr_en        (cr_en),
      .cr_tag       (cr_tag),
      .cr_cid       (cr_cid),
      .cr_ring      (cr_ring),
      .cr_slot      (cr_slot),
      .cr_head      (cr_head),
      .cr_row       (cr_row),
      .cr_die       (cr_die),
      .pr_status    (pr_status),
      .pr_word1     (pr_word1),
      .pr_mask      (pr_mask),
      .pr_is_read   (pr_is_read),
      .ab_aborted   (ab_aborted),
      .xr_member_vec(xr_member_vec),
      .xr_rb_vec    (xr_rb_vec),
      .xr_midx      (xr_midx),
      .mc_valid     (mc_valid),
      .mc_tag       (mc_tag),
      .mc_status    (mc_status),
      .mc_word1     (mc_word1),
      .rc_taken     (rc_taken),
      .rc_status    (rc_status),
      .fr_valid     (fr_valid),
      .fr_tag       (fr_tag),
      .fr_ring      (fr_ring),
      .fr_member    (fr_member),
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
      .ev_cmpl      (ev_cmpl),
      .ev_cpl_wr_err(ev_cpl_wr_err),
      .qm_log_valid (qm_log_valid),
      .qm_log_ready (qm_log_ready),
      .qm_log_data  (qm_log_data)
  );

endmodule
