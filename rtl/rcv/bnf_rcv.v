// bnf_rcv: recovery controller.
//
// Function: one context per read codeword in flight, identified by a slot the codeword owns.
//   Tier 0 bit-flip, tier 1 hard min-sum on the same slot, then the read-retry ladder (re-read
//   with offset set k = 0 .. cfg_retry_steps - 1, bit-flip then hard min-sum on the new slot),
//   then a soft read (three slots, combiner, soft min-sum), then uncorrectable. Decoded sectors
//   go to the DMA; every codeword is reported once on rc_cw with its decode history. Abort
//   marks the tag's contexts, which leave at their next boundary reporting ABORTED. A result
//   that the decoder's BCH result stage sent to the correction engine (bf_res_bch, ms_res_bch)
//   waits for the engine's bc_res: success goes to the DMA with the BCH flag, failure as the
//   decoder's failure.
// Structure: context table (flops, here), event pipeline bnf_rcv_evt, queues of context ids
//   (bnf_fifo_sync, one entry per context so they never overflow), the dispatchers bnf_rcv_jobs
//   (bit-flip, combiner + min-sum, re-read, DMA), report unit bnf_rcv_rpt.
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
    // a correction job of the BCH engine follows the result (from the decoder's result stage)
    input  wire [                                              NUM_BF-1:0] bf_res_bch,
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
    input  wire                                                            ms_res_abort,
    input  wire [                                                     5:0] ms_res_iter,
    input  wire                                                            ms_res_bch,
    // BCH correction engine result (ms: its job came from the min-sum decoder)
    input  wire                                                            bc_res_valid,
    output wire                                                            bc_res_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] bc_res_ctx,
    input  wire                                                            bc_res_ok,
    input  wire                                                            bc_res_ms,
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
    output wire                                                            rc_cw_bch,
    // slot free to the buffer
    output wire                                                            rc_free_valid,
    input  wire                                                            rc_free_ready,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] rc_free_slot,
    // abort broadcast, configuration, counter events
    input  wire                                                            qm_abort_valid,
    input  wire [                                    $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    input  wire [                                                     3:0] cfg_retry_steps,
    output wire [                                                     3:0] rc_ev_tier,
    output wire                                                            rc_ev_uncorr,
    // read-level tracking: update on retry success
    output wire                                                            rc_rlt_upd_valid,
    output wire [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] rc_rlt_upd_die,
    output wire [                                                     3:0] rc_rlt_upd_grp,
    output wire [                                                     2:0] rc_rlt_upd_step
);
  // The shared encodings are included whole; this module uses the tier codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam integer NCTX = BUF_SLOTS;
  localparam integer CTX_W = $clog2(BUF_SLOTS);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DIE_W = $clog2(NUM_CH * DIES_PER_CH);
  localparam integer PW_BF = CTX_W + 2;
  localparam integer PW_MS = 3 * CTX_W + 2 + 1;
  localparam integer PW_RD = TAG_W + DIE_W + 20 + 3 + 2 + 4 + 1;
  localparam integer PW_DMA = TAG_W + CTX_W + 3;
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 8 && (1 << CTX_W) == BUF_SLOTS)
  `BNF_ELAB_CHECK(g_chk_bf, NUM_BF >= 1)

  // ---------------------------------------------------------------- declarations
  // Context table
  reg     [       NCTX-1:0] cx_live_q;
  reg     [       NCTX-1:0] cx_abort_q;
  reg     [       NCTX-1:0] cx_live_nxt;
  reg     [       NCTX-1:0] cx_abort_nxt;
  reg     [      TAG_W-1:0] cx_tag_q      [0:NCTX-1];
  reg     [            2:0] cx_cw_q       [0:NCTX-1];
  reg     [            1:0] cx_code_q     [0:NCTX-1];
  reg     [      DIE_W-1:0] cx_die_q      [0:NCTX-1];
  reg     [           19:0] cx_row_q      [0:NCTX-1];
  reg     [      CTX_W-1:0] cx_cur_q      [0:NCTX-1];
  reg     [      CTX_W-1:0] cx_sa_q       [0:NCTX-1];
  reg     [      CTX_W-1:0] cx_sb_q       [0:NCTX-1];
  reg     [            2:0] cx_own_q      [0:NCTX-1];
  reg     [            1:0] cx_phase_q    [0:NCTX-1];
  reg     [            3:0] cx_step_q     [0:NCTX-1];
  reg                       cx_rsoft_q    [0:NCTX-1];
  reg     [            3:0] cx_oset_q     [0:NCTX-1];
  reg     [            1:0] cx_scnt_q     [0:NCTX-1];
  reg     [            2:0] cx_tier_q     [0:NCTX-1];
  reg     [            5:0] cx_iter_q     [0:NCTX-1];
  reg     [           15:0] cx_flips_q    [0:NCTX-1];
  reg                       cx_crc_q      [0:NCTX-1];
  reg                       cx_bch_q      [0:NCTX-1];
  reg     [            7:0] cx_status_q   [0:NCTX-1];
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
  wire                      ev_wr_bch;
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
  wire                      fa_wr_ready;
  wire                      fb_wr_ready;
  // Dispatchers: read indices, context fields read, aborted bits
  wire    [    4*CTX_W-1:0] dp_rd_idx;
  wire    [      PW_BF-1:0] dp_bf_rd;
  wire    [      PW_MS-1:0] dp_ms_rd;
  wire    [      PW_RD-1:0] dp_rdq_rd;
  wire    [     PW_DMA-1:0] dp_dma_rd;
  reg     [            3:0] dp_rd_aborted;
  // Report and free output
  wire    [      CTX_W-1:0] rp_rd_idx;
  wire                      rp_cl_en;
  wire    [      CTX_W-1:0] rp_cl_idx;
  wire                      rp_fr_valid;
  wire                      rp_fr_ready;
  wire    [      CTX_W-1:0] rp_fr_slot;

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
        cx_bch_q[w]    <= ev_wr_bch;
        cx_status_q[w] <= ev_wr_status;
      end
    end
  end

  // Aborted bits of the contexts the dispatchers read.
  integer k;
  always @* begin
    for (k = 0; k < 4; k = k + 1) begin
      dp_rd_aborted[k] = cx_abort_q[dp_rd_idx[k*CTX_W+:CTX_W]];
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
      .bf_res_bch       (bf_res_bch),
      .ms_res_valid     (ms_res_valid),
      .ms_res_ready     (ms_res_ready),
      .ms_res_ctx       (ms_res_ctx),
      .ms_res_ok        (ms_res_ok),
      .ms_res_abort     (ms_res_abort),
      .ms_res_iter      (ms_res_iter),
      .ms_res_bch       (ms_res_bch),
      .bc_res_valid     (bc_res_valid),
      .bc_res_ready     (bc_res_ready),
      .bc_res_ctx       (bc_res_ctx),
      .bc_res_ok        (bc_res_ok),
      .bc_res_ms        (bc_res_ms),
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
      .cb_bch           (cx_bch_q[ev_cb_idx]),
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
      .cx_wr_bch        (ev_wr_bch),
      .cx_wr_status     (ev_wr_status),
      .cx_cl_en         (ev_cl_en),
      .cx_cl_idx        (ev_cl_idx),
      .q_push           (ev_q_push),
      .q_ctx            (ev_q_ctx),
      .fa_push          (ev_fa_push),
      .fa_slot          (ev_fa_slot),
      .fb_push          (ev_fb_push),
      .fb_slot          (ev_fb_slot),
      .rl_upd_valid     (rc_rlt_upd_valid),
      .rl_upd_die       (rc_rlt_upd_die),
      .rl_upd_grp       (rc_rlt_upd_grp),
      .rl_upd_step      (rc_rlt_upd_step)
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

  // ---------------------------------------------------------------- dispatchers
  // Context fields each dispatcher reads (index from the dispatcher, fields the next cycle).
  assign dp_bf_rd = {cx_cur_q[dp_rd_idx[0*CTX_W+:CTX_W]], cx_code_q[dp_rd_idx[0*CTX_W+:CTX_W]]};

  assign dp_ms_rd = {
    cx_cur_q[dp_rd_idx[1*CTX_W+:CTX_W]],
    cx_sa_q[dp_rd_idx[1*CTX_W+:CTX_W]],
    cx_sb_q[dp_rd_idx[1*CTX_W+:CTX_W]],
    cx_code_q[dp_rd_idx[1*CTX_W+:CTX_W]],
    (cx_tier_q[dp_rd_idx[1*CTX_W+:CTX_W]] == TIER_SOFT)
  };

  assign dp_rdq_rd = {
    cx_tag_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_die_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_row_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_cw_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_code_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_oset_q[dp_rd_idx[2*CTX_W+:CTX_W]],
    cx_rsoft_q[dp_rd_idx[2*CTX_W+:CTX_W]]
  };

  assign dp_dma_rd = {
    cx_tag_q[dp_rd_idx[3*CTX_W+:CTX_W]],
    cx_cur_q[dp_rd_idx[3*CTX_W+:CTX_W]],
    cx_cw_q[dp_rd_idx[3*CTX_W+:CTX_W]]
  };

  bnf_rcv_jobs #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .NUM_BF     (NUM_BF),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_jobs (
      .clk           (clk),
      .rst_n         (rst_n),
      .q_valid       (qu_valid[3:0]),
      .q_head        (qu_head[4*CTX_W-1:0]),
      .q_pop         (qu_pop[3:0]),
      .rd_idx        (dp_rd_idx),
      .rd_bf         (dp_bf_rd),
      .rd_ms         (dp_ms_rd),
      .rd_rdq        (dp_rdq_rd),
      .rd_dma        (dp_dma_rd),
      .rd_aborted    (dp_rd_aborted),
      .dd_valid      (ev_dd_valid),
      .dd_ready      (ev_dd_ready),
      .dd_ctx        (ev_dd_ctx),
      .bf_job_valid  (bf_job_valid),
      .bf_job_ready  (bf_job_ready),
      .bf_job_slot   (bf_job_slot),
      .bf_job_code   (bf_job_code),
      .bf_job_ctx    (bf_job_ctx),
      .bf_res_valid  (bf_res_valid),
      .bf_res_ready  (bf_res_ready),
      .sc_job_valid  (sc_job_valid),
      .sc_job_ready  (sc_job_ready),
      .sc_job_soft   (sc_job_soft),
      .sc_job_slot0  (sc_job_slot0),
      .sc_job_slot1  (sc_job_slot1),
      .sc_job_slot2  (sc_job_slot2),
      .sc_job_code   (sc_job_code),
      .ms_job_valid  (ms_job_valid),
      .ms_job_ready  (ms_job_ready),
      .ms_job_soft   (ms_job_soft),
      .ms_job_wb_slot(ms_job_wb_slot),
      .ms_job_code   (ms_job_code),
      .ms_job_ctx    (ms_job_ctx),
      .rc_rd_valid   (rc_rd_valid),
      .rc_rd_ready   (rc_rd_ready),
      .rc_rd_tag     (rc_rd_tag),
      .rc_rd_ctx     (rc_rd_ctx),
      .rc_rd_die     (rc_rd_die),
      .rc_rd_row     (rc_rd_row),
      .rc_rd_cw      (rc_rd_cw),
      .rc_rd_code    (rc_rd_code),
      .rc_rd_oset    (rc_rd_oset),
      .rc_rd_soft    (rc_rd_soft),
      .rc_s2h_valid  (rc_s2h_valid),
      .rc_s2h_ready  (rc_s2h_ready),
      .rc_s2h_tag    (rc_s2h_tag),
      .rc_s2h_ctx    (rc_s2h_ctx),
      .rc_s2h_slot   (rc_s2h_slot),
      .rc_s2h_cw     (rc_s2h_cw)
  );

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
      .rd_bch       (cx_bch_q[rp_rd_idx]),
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
      .rc_cw_bch    (rc_cw_bch),
      .rc_ev_tier   (rc_ev_tier),
      .rc_ev_uncorr (rc_ev_uncorr)
  );

  // ---------------------------------------------------------------- slot free output
  bnf_rcv_free #(
      .BUF_SLOTS(BUF_SLOTS)
  ) u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .fa_push      (ev_fa_push),
      .fa_slot      (ev_fa_slot),
      .fa_wr_ready  (fa_wr_ready),
      .fb_push      (ev_fb_push),
      .fb_slot      (ev_fb_slot),
      .fb_wr_ready  (fb_wr_ready),
      .rp_valid     (rp_fr_valid),
      .rp_ready     (rp_fr_ready),
      .rp_slot      (rp_fr_slot),
      .rc_free_valid(rc_free_valid),
      .rc_free_ready(rc_free_ready),
      .rc_free_slot (rc_free_slot)
  );

  // Status outputs that only the checker uses: the queues are sized never to fill; the phase is
  // checked there.
  wire rc_unused;
  assign rc_unused = ^{qu_wr_ready, qu_count, fa_wr_ready, fb_wr_ready, cx_phase_q[0]};

endmodule
