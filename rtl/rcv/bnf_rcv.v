// bnf_rcv: recovery controller.
//
// Function: one context per read codeword in flight, identified by a slot the codeword owns.
//   Tier 0 bit-flip, tier 1 hard min-sum on the same slot, then the read-retry ladder (re-read
//   with offset set k = 0 .. cfg_retry_steps - 1, bit-flip then hard min-sum on the new slot),
//   then a soft read (three slots, combiner, soft min-sum), then uncorrectable. Decoded sectors
//   go to the DMA; every codeword is reported once on rc_cw with its decode history. Abort
//   marks the tag's contexts, which leave at their next boundary reporting ABORTED.
// Structure: context table (flops, here), event pipeline bnf_rcv_evt, queues of context ids
//   (bnf_fifo_sync, one entry per context so they never overflow), four dispatchers
//   bnf_rcv_disp (bit-flip, combiner + min-sum, re-read, DMA), report unit bnf_rcv_rpt.
// Handshakes: valid/ready (specification "Interfaces"); outputs from registers.
// Latency: ph_cw to bf_job 5 cycles (handshake to handshake); a result to the next job about 6.
`include "bnf_assert.vh"
module bnf_rcv #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer NUM_BF      = 2,
    parameter integer BUF_SLOTS   = 128
) (
    // clock and reset
    input  wire                                                            clk,
    input  wire                                                            rst_n,
    // codeword arrivals from the PHY adapters
    input  wire [                                              NUM_CH-1:0] ph_cw_valid,
    output wire [                                              NUM_CH-1:0] ph_cw_ready,
    input  wire [                             NUM_CH*$clog2(NUM_TAGS)-1:0] ph_cw_tag,
    input  wire [                            NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_cw_slot,
    input  wire [                                            NUM_CH*3-1:0] ph_cw_cw,
    input  wire [                                            NUM_CH*2-1:0] ph_cw_code,
    input  wire [                            NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_cw_rctx,
    input  wire [                                              NUM_CH-1:0] ph_cw_rctx_vld,
    input  wire [                                           NUM_CH*20-1:0] ph_cw_row,
    input  wire [NUM_CH*((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] ph_cw_ce,
    // bit-flip decoders
    output wire [                                              NUM_BF-1:0] bf_job_valid,
    input  wire [                                              NUM_BF-1:0] bf_job_ready,
    output wire [                            NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_job_slot,
    output wire [                                            NUM_BF*2-1:0] bf_job_code,
    output wire [                            NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_job_ctx,
    input  wire [                                              NUM_BF-1:0] bf_res_valid,
    output wire [                                              NUM_BF-1:0] bf_res_ready,
    input  wire [                            NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_res_ctx,
    input  wire [                                              NUM_BF-1:0] bf_res_ok,
    input  wire [                                              NUM_BF-1:0] bf_res_abort,
    output wire [                                           BUF_SLOTS-1:0] rc_cx_aborted,
    input  wire [                                            NUM_BF*6-1:0] bf_res_iter,
    input  wire [                                           NUM_BF*16-1:0] bf_res_flips,
    // soft-read combiner job
    output wire                                                            sc_job_valid,
    input  wire                                                            sc_job_ready,
    output wire                                                            sc_job_soft,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] sc_job_slot0,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] sc_job_slot1,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] sc_job_slot2,
    output wire [                                                     1:0] sc_job_code,
    // min-sum decoder
    output wire                                                            ms_job_valid,
    input  wire                                                            ms_job_ready,
    output wire                                                            ms_job_soft,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] ms_job_wb_slot,
    output wire [                                                     1:0] ms_job_code,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] ms_job_ctx,
    input  wire                                                            ms_res_valid,
    output wire                                                            ms_res_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] ms_res_ctx,
    input  wire                                                            ms_res_ok,
    input  wire [                                                     5:0] ms_res_iter,
    // re-read request to the die scheduler, and re-reads it removed
    output wire                                                            rc_rd_valid,
    input  wire                                                            rc_rd_ready,
    output wire [                                    $clog2(NUM_TAGS)-1:0] rc_rd_tag,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] rc_rd_ctx,
    output wire [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] rc_rd_die,
    output wire [                                                    19:0] rc_rd_row,
    output wire [                                                     2:0] rc_rd_cw,
    output wire [                                                     1:0] rc_rd_code,
    output wire [                                                     3:0] rc_rd_oset,
    output wire                                                            rc_rd_soft,
    input  wire                                                            sd_rd_drop_valid,
    output wire                                                            sd_rd_drop_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] sd_rd_drop_ctx,
    input  wire [                                                     7:0] sd_rd_drop_status,
    // DMA: sector release and sector written
    output wire                                                            rc_s2h_valid,
    input  wire                                                            rc_s2h_ready,
    output wire [                                    $clog2(NUM_TAGS)-1:0] rc_s2h_tag,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] rc_s2h_ctx,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] rc_s2h_slot,
    output wire [                                                     2:0] rc_s2h_cw,
    input  wire                                                            ds_done_valid,
    output wire                                                            ds_done_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] ds_done_ctx,
    input  wire [                                                     7:0] ds_done_status,
    // codeword report to the queue manager
    output wire                                                            rc_cw_valid,
    input  wire                                                            rc_cw_ready,
    output wire [                                    $clog2(NUM_TAGS)-1:0] rc_cw_tag,
    output wire [                                                     2:0] rc_cw_cw,
    output wire [                                                     7:0] rc_cw_status,
    output wire [                                                     2:0] rc_cw_tier,
    output wire [                                                     5:0] rc_cw_iter,
    output wire [                                                    15:0] rc_cw_flips,
    output wire [                                                     3:0] rc_cw_retry,
    output wire                                                            rc_cw_crc_err,
    // slot free to the buffer
    output wire                                                            rc_free_valid,
    input  wire                                                            rc_free_ready,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] rc_free_slot,
    // abort broadcast, configuration, counter events
    input  wire                                                            qm_abort_valid,
    input  wire [                                    $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    input  wire [                                                     3:0] cfg_retry_steps,
    output wire [                                                     3:0] rc_ev_tier,
    output wire                                                            rc_ev_uncorr
);
  // The shared encodings are included whole; this module uses the tier codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam integer NCTX = BUF_SLOTS;
  localparam integer CTX_W = $clog2(BUF_SLOTS);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DIE_W = $clog2(NUM_CH * DIES_PER_CH);
  localparam integer BF_CREDITS = 2;
  localparam integer BCW = $clog2(BF_CREDITS + 1);
  localparam integer PW_BF = CTX_W + 2;
  localparam integer PW_MS = 3 * CTX_W + 2 + 1;
  localparam integer PW_RD = TAG_W + DIE_W + 20 + 3 + 2 + 4 + 1;
  localparam integer PW_DMA = TAG_W + CTX_W + 3;
  localparam [BCW-1:0] BF_FULL = BF_CREDITS[BCW-1:0];
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 8 && (1 << CTX_W) == BUF_SLOTS)
  `BNF_ELAB_CHECK(g_chk_bf, NUM_BF >= 1)

  // ---------------------------------------------------------------- declarations
  // Context table
  reg     [       NCTX-1:0] cx_live_q;
  reg     [       NCTX-1:0] cx_abort_q;
  reg     [       NCTX-1:0] cx_live_nxt;
  reg     [       NCTX-1:0] cx_abort_nxt;
  reg     [      TAG_W-1:0] cx_tag_q          [0:NCTX-1];
  reg     [            2:0] cx_cw_q           [0:NCTX-1];
  reg     [            1:0] cx_code_q         [0:NCTX-1];
  reg     [      DIE_W-1:0] cx_die_q          [0:NCTX-1];
  reg     [           19:0] cx_row_q          [0:NCTX-1];
  reg     [      CTX_W-1:0] cx_cur_q          [0:NCTX-1];
  reg     [      CTX_W-1:0] cx_sa_q           [0:NCTX-1];
  reg     [      CTX_W-1:0] cx_sb_q           [0:NCTX-1];
  reg     [            2:0] cx_own_q          [0:NCTX-1];
  reg     [            1:0] cx_phase_q        [0:NCTX-1];
  reg     [            3:0] cx_step_q         [0:NCTX-1];
  reg                       cx_rsoft_q        [0:NCTX-1];
  reg     [            3:0] cx_oset_q         [0:NCTX-1];
  reg     [            1:0] cx_scnt_q         [0:NCTX-1];
  reg     [            2:0] cx_tier_q         [0:NCTX-1];
  reg     [            5:0] cx_iter_q         [0:NCTX-1];
  reg     [           15:0] cx_flips_q        [0:NCTX-1];
  reg                       cx_crc_q          [0:NCTX-1];
  reg     [            7:0] cx_status_q       [0:NCTX-1];
  // Event pipeline write, close and read ports
  wire                      ev_wr_en;
  wire    [      CTX_W-1:0] ev_wr_idx;
  wire                      ev_wr_open;
  wire                      ev_wr_abort;
  wire    [      TAG_W-1:0] ev_wr_tag;
  wire    [            2:0] ev_wr_cw;
  wire    [            1:0] ev_wr_code;
  wire    [      DIE_W-1:0] ev_wr_die;
  wire    [           19:0] ev_wr_row;
  wire    [      CTX_W-1:0] ev_wr_cur;
  wire    [      CTX_W-1:0] ev_wr_sa;
  wire    [      CTX_W-1:0] ev_wr_sb;
  wire    [            2:0] ev_wr_own;
  wire    [            1:0] ev_wr_phase;
  wire    [            3:0] ev_wr_step;
  wire                      ev_wr_rsoft;
  wire    [            3:0] ev_wr_oset;
  wire    [            1:0] ev_wr_scnt;
  wire    [            2:0] ev_wr_tier;
  wire    [            5:0] ev_wr_iter;
  wire    [           15:0] ev_wr_flips;
  wire                      ev_wr_crc;
  wire    [            7:0] ev_wr_status;
  wire                      ev_cl_en;
  wire    [      CTX_W-1:0] ev_cl_idx;
  wire    [      CTX_W-1:0] ev_cb_idx;
  wire    [      CTX_W-1:0] ev_cc_idx;
  reg     [     NUM_CH-1:0] ev_slot_live;
  wire    [            4:0] ev_q_push;
  wire    [      CTX_W-1:0] ev_q_ctx;
  wire                      ev_fa_push;
  wire    [      CTX_W-1:0] ev_fa_slot;
  wire                      ev_fb_push;
  wire    [      CTX_W-1:0] ev_fb_slot;
  wire    [            3:0] ev_dd_valid;
  wire    [            3:0] ev_dd_ready;
  wire    [    4*CTX_W-1:0] ev_dd_ctx;
  // Queues: {RPT, DMA, RD, MS, BF} and the two free FIFOs
  wire    [            4:0] qu_valid;
  wire    [            4:0] qu_pop;
  wire    [    5*CTX_W-1:0] qu_head;
  wire    [            4:0] qu_wr_ready;
  wire    [5*(CTX_W+1)-1:0] qu_count;
  wire                      fa_valid;
  wire                      fa_pop;
  wire    [      CTX_W-1:0] fa_head;
  wire                      fa_wr_ready;
  wire    [        CTX_W:0] fa_count;
  wire                      fb_valid;
  wire                      fb_pop;
  wire    [      CTX_W-1:0] fb_head;
  wire                      fb_wr_ready;
  wire    [        CTX_W:0] fb_count;
  // Dispatchers: read indices, jobs
  wire    [    4*CTX_W-1:0] dp_rd_idx;
  wire    [      PW_BF-1:0] dp_bf_rd;
  wire    [      PW_MS-1:0] dp_ms_rd;
  wire    [      PW_RD-1:0] dp_rdq_rd;
  wire    [     PW_DMA-1:0] dp_dma_rd;
  wire                      dp_bf_valid;
  wire                      dp_bf_ready;
  wire    [      CTX_W-1:0] dp_bf_ctx;
  wire    [      PW_BF-1:0] dp_bf_data;
  wire    [     NUM_BF-1:0] dp_bf_sel;
  wire                      dp_ms_valid;
  wire                      dp_ms_ready;
  wire    [      CTX_W-1:0] dp_ms_ctx;
  wire    [      PW_MS-1:0] dp_ms_data;
  wire                      dp_rdq_valid;
  wire    [      CTX_W-1:0] dp_rdq_ctx;
  wire    [      PW_RD-1:0] dp_rdq_data;
  wire                      dp_dma_valid;
  wire    [      CTX_W-1:0] dp_dma_ctx;
  wire    [     PW_DMA-1:0] dp_dma_data;
  wire                      dp_unused_sel;
  wire                      dp_unused_sel_rd;
  wire                      dp_unused_sel_dma;
  // Bit-flip decoder credits and choice
  wire    [     NUM_BF-1:0] bc_take;
  wire    [     NUM_BF-1:0] bc_give;
  wire    [ NUM_BF*BCW-1:0] bc_count;
  wire    [     NUM_BF-1:0] bc_avail;
  reg     [     NUM_BF-1:0] bc_free_now;
  reg     [     NUM_BF-1:0] bc_idle_now;
  wire    [     NUM_BF-1:0] bc_req;
  wire    [     NUM_BF-1:0] bc_pick;
  // Combiner and min-sum pair
  reg                       pm_sc_sent_q;
  reg                       pm_ms_sent_q;
  wire                      pm_sc_fire;
  wire                      pm_ms_fire;
  // Report and free output
  wire    [      CTX_W-1:0] rp_rd_idx;
  wire                      rp_cl_en;
  wire    [      CTX_W-1:0] rp_cl_idx;
  wire                      rp_fr_valid;
  wire                      rp_fr_ready;
  wire    [      CTX_W-1:0] rp_fr_slot;
  reg                       fo_valid_q;
  reg     [      CTX_W-1:0] fo_slot_q;
  wire                      fo_load;
  wire                      fo_pick_rp;
  wire                      fo_pick_fa;
  wire                      fo_pick_fb;

  // ---------------------------------------------------------------- context table
  // live: set when a context opens, cleared when it closes (moved away, or reported).
  // aborted: written when a context opens; an abort pulse marks every live context of its tag.
  integer                   i;
  always @* begin
    for (i = 0; i < NCTX; i = i + 1) begin
      if (ev_wr_en && ev_wr_open && (ev_wr_idx == i[CTX_W-1:0])) begin
        cx_live_nxt[i]  = 1'b1;
        cx_abort_nxt[i] = ev_wr_abort;
      end else begin
        cx_live_nxt[i] = cx_live_q[i] && !(ev_cl_en && (ev_cl_idx == i[CTX_W-1:0]))
            && !(rp_cl_en && (rp_cl_idx == i[CTX_W-1:0]));
        cx_abort_nxt[i] = cx_abort_q[i]
            || (qm_abort_valid && cx_live_q[i] && (cx_tag_q[i] == qm_abort_tag));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_live_q  <= {NCTX{1'b0}};
      cx_abort_q <= {NCTX{1'b0}};
    end else begin
      cx_live_q  <= cx_live_nxt;
      cx_abort_q <= cx_abort_nxt;
    end
  end

  integer w;
  always @(posedge clk) begin
    for (w = 0; w < NCTX; w = w + 1) begin
      if (ev_wr_en && (ev_wr_idx == w[CTX_W-1:0])) begin
        cx_tag_q[w]    <= ev_wr_tag;
        cx_cw_q[w]     <= ev_wr_cw;
        cx_code_q[w]   <= ev_wr_code;
        cx_die_q[w]    <= ev_wr_die;
        cx_row_q[w]    <= ev_wr_row;
        cx_cur_q[w]    <= ev_wr_cur;
        cx_sa_q[w]     <= ev_wr_sa;
        cx_sb_q[w]     <= ev_wr_sb;
        cx_own_q[w]    <= ev_wr_own;
        cx_phase_q[w]  <= ev_wr_phase;
        cx_step_q[w]   <= ev_wr_step;
        cx_rsoft_q[w]  <= ev_wr_rsoft;
        cx_oset_q[w]   <= ev_wr_oset;
        cx_scnt_q[w]   <= ev_wr_scnt;
        cx_tier_q[w]   <= ev_wr_tier;
        cx_iter_q[w]   <= ev_wr_iter;
        cx_flips_q[w]  <= ev_wr_flips;
        cx_crc_q[w]    <= ev_wr_crc;
        cx_status_q[w] <= ev_wr_status;
      end
    end
  end

  // Aborted live contexts, to the bit-flip decoders (a job ends at its next boundary).
  assign rc_cx_aborted = cx_abort_q & cx_live_q;

  // Live check of each channel's arriving slot.
  integer c;
  always @* begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      ev_slot_live[c] = cx_live_q[ph_cw_slot[c*CTX_W+:CTX_W]];
    end
  end

  // ---------------------------------------------------------------- event pipeline
  bnf_rcv_evt #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .NUM_BF     (NUM_BF),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_evt (
      .clk              (clk),
      .rst_n            (rst_n),
      .ph_cw_valid      (ph_cw_valid),
      .ph_cw_ready      (ph_cw_ready),
      .ph_cw_tag        (ph_cw_tag),
      .ph_cw_slot       (ph_cw_slot),
      .ph_cw_cw         (ph_cw_cw),
      .ph_cw_code       (ph_cw_code),
      .ph_cw_rctx       (ph_cw_rctx),
      .ph_cw_rctx_vld   (ph_cw_rctx_vld),
      .ph_cw_row        (ph_cw_row),
      .ph_cw_ce         (ph_cw_ce),
      .ph_cw_slot_live  (ev_slot_live),
      .bf_res_valid     (bf_res_valid),
      .bf_res_ready     (bf_res_ready),
      .bf_res_ctx       (bf_res_ctx),
      .bf_res_ok        (bf_res_ok),
      .bf_res_abort     (bf_res_abort),
      .bf_res_iter      (bf_res_iter),
      .bf_res_flips     (bf_res_flips),
      .ms_res_valid     (ms_res_valid),
      .ms_res_ready     (ms_res_ready),
      .ms_res_ctx       (ms_res_ctx),
      .ms_res_ok        (ms_res_ok),
      .ms_res_iter      (ms_res_iter),
      .ds_done_valid    (ds_done_valid),
      .ds_done_ready    (ds_done_ready),
      .ds_done_ctx      (ds_done_ctx),
      .ds_done_status   (ds_done_status),
      .sd_rd_drop_valid (sd_rd_drop_valid),
      .sd_rd_drop_ready (sd_rd_drop_ready),
      .sd_rd_drop_ctx   (sd_rd_drop_ctx),
      .sd_rd_drop_status(sd_rd_drop_status),
      .dd_valid         (ev_dd_valid),
      .dd_ready         (ev_dd_ready),
      .dd_ctx           (ev_dd_ctx),
      .qm_abort_valid   (qm_abort_valid),
      .qm_abort_tag     (qm_abort_tag),
      .cfg_retry_steps  (cfg_retry_steps),
      .cb_idx           (ev_cb_idx),
      .cb_tag           (cx_tag_q[ev_cb_idx]),
      .cb_cw            (cx_cw_q[ev_cb_idx]),
      .cb_code          (cx_code_q[ev_cb_idx]),
      .cb_die           (cx_die_q[ev_cb_idx]),
      .cb_row           (cx_row_q[ev_cb_idx]),
      .cb_cur           (cx_cur_q[ev_cb_idx]),
      .cb_sa            (cx_sa_q[ev_cb_idx]),
      .cb_sb            (cx_sb_q[ev_cb_idx]),
      .cb_own           (cx_own_q[ev_cb_idx]),
      .cb_step          (cx_step_q[ev_cb_idx]),
      .cb_rsoft         (cx_rsoft_q[ev_cb_idx]),
      .cb_oset          (cx_oset_q[ev_cb_idx]),
      .cb_scnt          (cx_scnt_q[ev_cb_idx]),
      .cb_tier          (cx_tier_q[ev_cb_idx]),
      .cb_iter          (cx_iter_q[ev_cb_idx]),
      .cb_flips         (cx_flips_q[ev_cb_idx]),
      .cb_crc           (cx_crc_q[ev_cb_idx]),
      .cc_idx           (ev_cc_idx),
      .cc_aborted       (cx_abort_q[ev_cc_idx]),
      .cx_wr_en         (ev_wr_en),
      .cx_wr_idx        (ev_wr_idx),
      .cx_wr_open       (ev_wr_open),
      .cx_wr_abort      (ev_wr_abort),
      .cx_wr_tag        (ev_wr_tag),
      .cx_wr_cw         (ev_wr_cw),
      .cx_wr_code       (ev_wr_code),
      .cx_wr_die        (ev_wr_die),
      .cx_wr_row        (ev_wr_row),
      .cx_wr_cur        (ev_wr_cur),
      .cx_wr_sa         (ev_wr_sa),
      .cx_wr_sb         (ev_wr_sb),
      .cx_wr_own        (ev_wr_own),
      .cx_wr_phase      (ev_wr_phase),
      .cx_wr_step       (ev_wr_step),
      .cx_wr_rsoft      (ev_wr_rsoft),
      .cx_wr_oset       (ev_wr_oset),
      .cx_wr_scnt       (ev_wr_scnt),
      .cx_wr_tier       (ev_wr_tier),
      .cx_wr_iter       (ev_wr_iter),
      .cx_wr_flips      (ev_wr_flips),
      .cx_wr_crc        (ev_wr_crc),
      .cx_wr_status     (ev_wr_status),
      .cx_cl_en         (ev_cl_en),
      .cx_cl_idx        (ev_cl_idx),
      .q_push           (ev_q_push),
      .q_ctx            (ev_q_ctx),
      .fa_push          (ev_fa_push),
      .fa_slot          (ev_fa_slot),
      .fb_push          (ev_fb_push),
      .fb_slot          (ev_fb_slot)
  );

  // ---------------------------------------------------------------- queues
  genvar q;
  generate
    for (q = 0; q < 5; q = q + 1) begin : g_queue
      bnf_fifo_sync #(
          .WIDTH(CTX_W),
          .DEPTH(NCTX)
      ) u_queue (
          .clk     (clk),
          .rst_n   (rst_n),
          .wr_valid(ev_q_push[q]),
          .wr_ready(qu_wr_ready[q]),
          .wr_data (ev_q_ctx),
          .rd_valid(qu_valid[q]),
          .rd_ready(qu_pop[q]),
          .rd_data (qu_head[q*CTX_W+:CTX_W]),
          .count   (qu_count[q*(CTX_W+1)+:CTX_W+1])
      );
    end
  endgenerate

  bnf_fifo_sync #(
      .WIDTH(CTX_W),
      .DEPTH(NCTX)
  ) u_free_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ev_fa_push),
      .wr_ready(fa_wr_ready),
      .wr_data (ev_fa_slot),
      .rd_valid(fa_valid),
      .rd_ready(fa_pop),
      .rd_data (fa_head),
      .count   (fa_count)
  );

  bnf_fifo_sync #(
      .WIDTH(CTX_W),
      .DEPTH(NCTX)
  ) u_free_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ev_fb_push),
      .wr_ready(fb_wr_ready),
      .wr_data (ev_fb_slot),
      .rd_valid(fb_valid),
      .rd_ready(fb_pop),
      .rd_data (fb_head),
      .count   (fb_count)
  );

  // ---------------------------------------------------------------- dispatcher: bit-flip
  // Decoder credits: BF_CREDITS jobs per decoder (one ingesting while one decodes). The choice
  // is made when the job is formed, from the credits net of a job taken in the same cycle: an
  // idle decoder first, else one with a free credit. The job's valid never depends on a ready.
  genvar d;
  generate
    for (d = 0; d < NUM_BF; d = d + 1) begin : g_bf_credit
      bnf_credit_cnt #(
          .MAX (BF_CREDITS),
          .INIT(BF_CREDITS)
      ) u_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .take (bc_take[d]),
          .give (bc_give[d]),
          .count(bc_count[d*BCW+:BCW]),
          .avail(bc_avail[d])
      );
    end
  endgenerate

  assign bc_take = bf_job_valid & bf_job_ready;
  assign bc_give = bf_res_valid & bf_res_ready;

  integer b;
  always @* begin
    for (b = 0; b < NUM_BF; b = b + 1) begin
      bc_free_now[b] = (bc_count[b*BCW+:BCW] - {{(BCW - 1) {1'b0}}, bc_take[b]}) != {BCW{1'b0}};
      bc_idle_now[b] = (bc_count[b*BCW+:BCW] - {{(BCW - 1) {1'b0}}, bc_take[b]}) == BF_FULL;
    end
  end

  assign bc_req = (|bc_idle_now) ? bc_idle_now : bc_free_now;

  generate
    if (NUM_BF >= 2) begin : g_bf_pick
      wire [$clog2(NUM_BF)-1:0] bc_pick_idx;
      bnf_arb_prio #(
          .N(NUM_BF)
      ) u_pick (
          .req    (bc_req),
          .gnt    (bc_pick),
          .gnt_idx(bc_pick_idx)
      );
      wire bc_unused;
      assign bc_unused = ^bc_pick_idx;
    end else begin : g_bf_one
      assign bc_pick = bc_req;
    end
  endgenerate

  assign dp_bf_rd = {cx_cur_q[dp_rd_idx[0*CTX_W+:CTX_W]], cx_code_q[dp_rd_idx[0*CTX_W+:CTX_W]]};

  bnf_rcv_disp #(
      .CTX_W(CTX_W),
      .PW   (PW_BF),
      .SELW (NUM_BF)
  ) u_disp_bf (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (qu_valid[0]),
      .q_ctx     (qu_head[0*CTX_W+:CTX_W]),
      .q_pop     (qu_pop[0]),
      .rd_idx    (dp_rd_idx[0*CTX_W+:CTX_W]),
      .rd_data   (dp_bf_rd),
      .rd_aborted(cx_abort_q[dp_rd_idx[0*CTX_W+:CTX_W]]),
      .ld_ok     (|bc_free_now),
      .ld_sel    (bc_pick),
      .job_valid (dp_bf_valid),
      .job_ready (dp_bf_ready),
      .job_ctx   (dp_bf_ctx),
      .job_data  (dp_bf_data),
      .job_sel   (dp_bf_sel),
      .dd_valid  (ev_dd_valid[0]),
      .dd_ready  (ev_dd_ready[0]),
      .dd_ctx    (ev_dd_ctx[0*CTX_W+:CTX_W])
  );

  assign bf_job_valid = {NUM_BF{dp_bf_valid}} & dp_bf_sel;
  assign bf_job_slot = {NUM_BF{dp_bf_data[PW_BF-1-:CTX_W]}};
  assign bf_job_code = {NUM_BF{dp_bf_data[1:0]}};
  assign bf_job_ctx = {NUM_BF{dp_bf_ctx}};
  assign dp_bf_ready = |(bf_job_ready & dp_bf_sel);

  // ---------------------------------------------------------------- dispatcher: combiner, min-sum
  // The combiner job and the min-sum job of a context go out together, each on its own
  // handshake, so both units see the jobs in the same order.
  assign dp_ms_rd = {
    cx_cur_q[dp_rd_idx[1*CTX_W+:CTX_W]],
    cx_sa_q[dp_rd_idx[1*CTX_W+:CTX_W]],
    cx_sb_q[dp_rd_idx[1*CTX_W+:CTX_W]],
    cx_code_q[dp_rd_idx[1*CTX_W+:CTX_W]],
    (cx_tier_q[dp_rd_idx[1*CTX_W+:CTX_W]] == TIER_SOFT)
  };

  bnf_rcv_disp #(
      .CTX_W(CTX_W),
      .PW   (PW_MS),
      .SELW (1)
  ) u_disp_ms (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (qu_valid[1]),
      .q_ctx     (qu_head[1*CTX_W+:CTX_W]),
      .q_pop     (qu_pop[1]),
      .rd_idx    (dp_rd_idx[1*CTX_W+:CTX_W]),
      .rd_data   (dp_ms_rd),
      .rd_aborted(cx_abort_q[dp_rd_idx[1*CTX_W+:CTX_W]]),
      .ld_ok     (1'b1),
      .ld_sel    (1'b1),
      .job_valid (dp_ms_valid),
      .job_ready (dp_ms_ready),
      .job_ctx   (dp_ms_ctx),
      .job_data  (dp_ms_data),
      .job_sel   (dp_unused_sel),
      .dd_valid  (ev_dd_valid[1]),
      .dd_ready  (ev_dd_ready[1]),
      .dd_ctx    (ev_dd_ctx[1*CTX_W+:CTX_W])
  );

  assign pm_sc_fire  = sc_job_valid && sc_job_ready;
  assign pm_ms_fire  = ms_job_valid && ms_job_ready;
  assign dp_ms_ready = (pm_sc_sent_q || pm_sc_fire) && (pm_ms_sent_q || pm_ms_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_sc_sent_q <= 1'b0;
      pm_ms_sent_q <= 1'b0;
    end else if (dp_ms_valid && dp_ms_ready) begin
      pm_sc_sent_q <= 1'b0;
      pm_ms_sent_q <= 1'b0;
    end else begin
      pm_sc_sent_q <= pm_sc_sent_q || pm_sc_fire;
      pm_ms_sent_q <= pm_ms_sent_q || pm_ms_fire;
    end
  end

  assign sc_job_valid = dp_ms_valid && !pm_sc_sent_q;
  assign sc_job_soft = dp_ms_data[0];
  assign sc_job_slot0 = dp_ms_data[PW_MS-1-:CTX_W];
  assign sc_job_slot1 = dp_ms_data[PW_MS-1-CTX_W-:CTX_W];
  assign sc_job_slot2 = dp_ms_data[PW_MS-1-2*CTX_W-:CTX_W];
  assign sc_job_code = dp_ms_data[2:1];
  assign ms_job_valid = dp_ms_valid && !pm_ms_sent_q;
  assign ms_job_soft = dp_ms_data[0];
  assign ms_job_wb_slot = dp_ms_data[PW_MS-1-:CTX_W];
  assign ms_job_code = dp_ms_data[2:1];
  assign ms_job_ctx = dp_ms_ctx;

  // ---------------------------------------------------------------- dispatcher: re-read
  assign dp_rdq_rd = {
    cx_tag_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_die_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_row_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_cw_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_code_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_oset_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_rsoft_q[dp_rd_idx[2*CTX_W+:CTX_W]]
  };

  bnf_rcv_disp #(
      .CTX_W(CTX_W),
      .PW   (PW_RD),
      .SELW (1)
  ) u_disp_rd (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (qu_valid[2]),
      .q_ctx     (qu_head[2*CTX_W+:CTX_W]),
      .q_pop     (qu_pop[2]),
      .rd_idx    (dp_rd_idx[2*CTX_W+:CTX_W]),
      .rd_data   (dp_rdq_rd),
      .rd_aborted(cx_abort_q[dp_rd_idx[2*CTX_W+:CTX_W]]),
      .ld_ok     (1'b1),
      .ld_sel    (1'b1),
      .job_valid (dp_rdq_valid),
      .job_ready (rc_rd_ready),
      .job_ctx   (dp_rdq_ctx),
      .job_data  (dp_rdq_data),
      .job_sel   (dp_unused_sel_rd),
      .dd_valid  (ev_dd_valid[2]),
      .dd_ready  (ev_dd_ready[2]),
      .dd_ctx    (ev_dd_ctx[2*CTX_W+:CTX_W])
  );

  assign rc_rd_valid = dp_rdq_valid;
  assign rc_rd_ctx = dp_rdq_ctx;
  assign rc_rd_tag = dp_rdq_data[PW_RD-1-:TAG_W];
  assign rc_rd_die = dp_rdq_data[PW_RD-1-TAG_W-:DIE_W];
  assign rc_rd_row = dp_rdq_data[10+:20];
  assign rc_rd_cw = dp_rdq_data[7+:3];
  assign rc_rd_code = dp_rdq_data[5+:2];
  assign rc_rd_oset = dp_rdq_data[1+:4];
  assign rc_rd_soft = dp_rdq_data[0];

  // ---------------------------------------------------------------- dispatcher: DMA
  assign dp_dma_rd = {
    cx_tag_q[dp_rd_idx[3*CTX_W+:CTX_W]],
    cx_cur_q[dp_rd_idx[3*CTX_W+:CTX_W]],
    cx_cw_q[dp_rd_idx[3*CTX_W+:CTX_W]]
  };

  bnf_rcv_disp #(
      .CTX_W(CTX_W),
      .PW   (PW_DMA),
      .SELW (1)
  ) u_disp_dma (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (qu_valid[3]),
      .q_ctx     (qu_head[3*CTX_W+:CTX_W]),
      .q_pop     (qu_pop[3]),
      .rd_idx    (dp_rd_idx[3*CTX_W+:CTX_W]),
      .rd_data   (dp_dma_rd),
      .rd_aborted(cx_abort_q[dp_rd_idx[3*CTX_W+:CTX_W]]),
      .ld_ok     (1'b1),
      .ld_sel    (1'b1),
      .job_valid (dp_dma_valid),
      .job_ready (rc_s2h_ready),
      .job_ctx   (dp_dma_ctx),
      .job_data  (dp_dma_data),
      .job_sel   (dp_unused_sel_dma),
      .dd_valid  (ev_dd_valid[3]),
      .dd_ready  (ev_dd_ready[3]),
      .dd_ctx    (ev_dd_ctx[3*CTX_W+:CTX_W])
  );

  assign rc_s2h_valid = dp_dma_valid;
  assign rc_s2h_ctx   = dp_dma_ctx;
  assign rc_s2h_tag   = dp_dma_data[PW_DMA-1-:TAG_W];
  assign rc_s2h_slot  = dp_dma_data[3+:CTX_W];
  assign rc_s2h_cw    = dp_dma_data[2:0];

  // ---------------------------------------------------------------- report
  bnf_rcv_rpt #(
      .CTX_W(CTX_W),
      .TAG_W(TAG_W)
  ) u_rpt (
      .clk          (clk),
      .rst_n        (rst_n),
      .q_valid      (qu_valid[4]),
      .q_ctx        (qu_head[4*CTX_W+:CTX_W]),
      .q_pop        (qu_pop[4]),
      .rd_idx       (rp_rd_idx),
      .rd_tag       (cx_tag_q[rp_rd_idx]),
      .rd_cw        (cx_cw_q[rp_rd_idx]),
      .rd_status    (cx_status_q[rp_rd_idx]),
      .rd_tier      (cx_tier_q[rp_rd_idx]),
      .rd_iter      (cx_iter_q[rp_rd_idx]),
      .rd_flips     (cx_flips_q[rp_rd_idx]),
      .rd_step      (cx_step_q[rp_rd_idx]),
      .rd_crc       (cx_crc_q[rp_rd_idx]),
      .rd_cur       (cx_cur_q[rp_rd_idx]),
      .rd_sa        (cx_sa_q[rp_rd_idx]),
      .rd_sb        (cx_sb_q[rp_rd_idx]),
      .rd_own       (cx_own_q[rp_rd_idx]),
      .cl_en        (rp_cl_en),
      .cl_idx       (rp_cl_idx),
      .fr_valid     (rp_fr_valid),
      .fr_ready     (rp_fr_ready),
      .fr_slot      (rp_fr_slot),
      .rc_cw_valid  (rc_cw_valid),
      .rc_cw_ready  (rc_cw_ready),
      .rc_cw_tag    (rc_cw_tag),
      .rc_cw_cw     (rc_cw_cw),
      .rc_cw_status (rc_cw_status),
      .rc_cw_tier   (rc_cw_tier),
      .rc_cw_iter   (rc_cw_iter),
      .rc_cw_flips  (rc_cw_flips),
      .rc_cw_retry  (rc_cw_retry),
      .rc_cw_crc_err(rc_cw_crc_err),
      .rc_ev_tier   (rc_ev_tier),
      .rc_ev_uncorr (rc_ev_uncorr)
  );

  // ---------------------------------------------------------------- slot free output
  // One register in front of rc_free so its payload is stable; the report unit first, then FA,
  // then FB.
  assign fo_load     = !fo_valid_q || rc_free_ready;
  assign fo_pick_rp  = fo_load && rp_fr_valid;
  assign fo_pick_fa  = fo_load && !rp_fr_valid && fa_valid;
  assign fo_pick_fb  = fo_load && !rp_fr_valid && !fa_valid && fb_valid;
  assign rp_fr_ready = fo_pick_rp;
  assign fa_pop      = fo_pick_fa;
  assign fb_pop      = fo_pick_fb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_valid_q <= 1'b0;
    end else if (fo_load) begin
      fo_valid_q <= rp_fr_valid || fa_valid || fb_valid;
    end
  end

  always @(posedge clk) begin
    if (fo_pick_rp) begin
      fo_slot_q <= rp_fr_slot;
    end else if (fo_pick_fa) begin
      fo_slot_q <= fa_head;
    end else if (fo_pick_fb) begin
      fo_slot_q <= fb_head;
    end
  end

  assign rc_free_valid = fo_valid_q;
  assign rc_free_slot  = fo_slot_q;

  // Status outputs that only the checker uses: the queues are sized never to fill; the phase is
  // checked there; the credit avail flags and the combiner selection output are not needed.
  wire rc_unused;
  assign rc_unused = ^{qu_wr_ready, qu_count, fa_wr_ready, fa_count, fb_wr_ready, fb_count,
                       bc_avail, dp_unused_sel, dp_unused_sel_rd, dp_unused_sel_dma,
                       cx_phase_q[0]};

endmodule
