// bnf_rcv_evt: event pipeline of the recovery controller.
//
// Function: stage A (bnf_rcv_evt_sel) selects one event per cycle (fixed priority: dispatcher
//   drops, ds_done, ms_res, bc_res, bf_res round robin, sd_rd_drop, ph_cw round robin); stage B
//   registers it and reads the context record; stage C decides the codeword's next step,
//   writes the record (or opens a moved context and closes the old one), pushes the context
//   into at most one queue and up to two slots into the free FIFOs. Stage C never stalls (the queues cannot overflow).
// Hazards: stage C writes a record the cycle after stage B read it, so stage A holds an event
//   that touches a context of the event in stage B (its context, or for an arrival its slot).
//   The aborted bit is read again in stage C and ORed with an abort pulse of that cycle.
// Arrivals: a ph_cw waits one cycle after its payload appears, for the registered check that the
//   context of its slot is not live (a finished context may still be waiting for its report).
// BCH: a decoder result with bch set waits for the correction engine (phase BCH, no queue);
//   the engine's result (bc_res) is then taken as a success with the BCH flag or as the
//   decoder's failure.
// Handshakes: each source's ready is its selection in stage A.
// Latency: event accepted in cycle t, record written and queue pushed at the end of t+2.
`include "bnf_assert.vh"
module bnf_rcv_evt #(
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
    input  wire [                                              NUM_CH-1:0] ph_cw_slot_live,
    // bit-flip results
    input  wire [                                              NUM_BF-1:0] bf_res_valid,
    output wire [                                              NUM_BF-1:0] bf_res_ready,
    input  wire [                            NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_res_ctx,
    input  wire [                                              NUM_BF-1:0] bf_res_ok,
    input  wire [                                              NUM_BF-1:0] bf_res_abort,
    input  wire [                                            NUM_BF*6-1:0] bf_res_iter,
    input  wire [                                           NUM_BF*16-1:0] bf_res_flips,
    input  wire [                                              NUM_BF-1:0] bf_res_bch,
    // min-sum result
    input  wire                                                            ms_res_valid,
    output wire                                                            ms_res_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] ms_res_ctx,
    input  wire                                                            ms_res_ok,
    input  wire                                                            ms_res_abort,
    input  wire [                                                     5:0] ms_res_iter,
    input  wire                                                            ms_res_bch,
    // BCH correction engine result
    input  wire                                                            bc_res_valid,
    output wire                                                            bc_res_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] bc_res_ctx,
    input  wire                                                            bc_res_ok,
    input  wire                                                            bc_res_ms,
    // DMA sector written
    input  wire                                                            ds_done_valid,
    output wire                                                            ds_done_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] ds_done_ctx,
    input  wire [                                                     7:0] ds_done_status,
    // re-read removed by the scheduler
    input  wire                                                            sd_rd_drop_valid,
    output wire                                                            sd_rd_drop_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] sd_rd_drop_ctx,
    input  wire [                                                     7:0] sd_rd_drop_status,
    // aborted contexts popped by the dispatchers
    input  wire [                                                     3:0] dd_valid,
    output wire [                                                     3:0] dd_ready,
    input  wire [                                 4*$clog2(BUF_SLOTS)-1:0] dd_ctx,
    // abort broadcast and configuration
    input  wire                                                            qm_abort_valid,
    input  wire [                                    $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    input  wire [                                                     3:0] cfg_retry_steps,
    // context record read by stage B
    output wire [                                   $clog2(BUF_SLOTS)-1:0] cb_idx,
    input  wire [                                    $clog2(NUM_TAGS)-1:0] cb_tag,
    input  wire [                                                     2:0] cb_cw,
    input  wire [                                                     1:0] cb_code,
    input  wire [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] cb_die,
    input  wire [                                                    19:0] cb_row,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] cb_cur,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] cb_sa,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] cb_sb,
    input  wire [                                                     2:0] cb_own,
    input  wire [                                                     3:0] cb_step,
    input  wire                                                            cb_rsoft,
    input  wire [                                                     3:0] cb_oset,
    input  wire [                                                     1:0] cb_scnt,
    input  wire [                                                     2:0] cb_tier,
    input  wire [                                                     5:0] cb_iter,
    input  wire [                                                    15:0] cb_flips,
    input  wire                                                            cb_crc,
    input  wire                                                            cb_bch,
    // aborted bit read by stage C
    output wire [                                   $clog2(BUF_SLOTS)-1:0] cc_idx,
    input  wire                                                            cc_aborted,
    // context record write by stage C
    output wire                                                            cx_wr_en,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] cx_wr_idx,
    output wire                                                            cx_wr_open,
    output wire                                                            cx_wr_abort,
    output wire [                                    $clog2(NUM_TAGS)-1:0] cx_wr_tag,
    output wire [                                                     2:0] cx_wr_cw,
    output wire [                                                     1:0] cx_wr_code,
    output wire [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] cx_wr_die,
    output wire [                                                    19:0] cx_wr_row,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] cx_wr_cur,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] cx_wr_sa,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] cx_wr_sb,
    output wire [                                                     2:0] cx_wr_own,
    output wire [                                                     1:0] cx_wr_phase,
    output wire [                                                     3:0] cx_wr_step,
    output wire                                                            cx_wr_rsoft,
    output wire [                                                     3:0] cx_wr_oset,
    output wire [                                                     1:0] cx_wr_scnt,
    output wire [                                                     2:0] cx_wr_tier,
    output wire [                                                     5:0] cx_wr_iter,
    output wire [                                                    15:0] cx_wr_flips,
    output wire                                                            cx_wr_crc,
    output wire                                                            cx_wr_bch,
    output wire [                                                     7:0] cx_wr_status,
    // close of the context a codeword moved away from
    output wire                                                            cx_cl_en,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] cx_cl_idx,
    // queue push: one-hot {RPT, DMA, RD, MS, BF}, and the slot free FIFOs
    output wire [                                                     4:0] q_push,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] q_ctx,
    output wire                                                            fa_push,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] fa_slot,
    output wire                                                            fb_push,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] fb_slot,
    // read-level tracking: update on retry success (registered pulse)
    output wire                                                            rl_upd_valid,
    output wire [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] rl_upd_die,
    output wire [                                                     3:0] rl_upd_grp,
    output wire [                                                     2:0] rl_upd_step
);
  // The shared encodings are included whole; this module uses the status codes and tiers.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer DIE_W = $clog2(NUM_CH * DIES_PER_CH);
  // Event types
  `include "bnf_rcv_defs.vh"
  // Context phases (record field; must match bnf_rcv's checker)
  localparam [1:0] PH_ACTIVE = 2'd0;  // in a queue, a decoder or the DMA
  localparam [1:0] PH_WAIT = 2'd1;  // waiting for re-read data
  localparam [1:0] PH_REPORT = 2'd2;  // waiting for its report
  localparam [1:0] PH_BCH = 2'd3;  // waiting for the BCH correction engine
  // Queue bits of q_push
  localparam integer QB_BF = 0;
  localparam integer QB_MS = 1;
  localparam integer QB_RD = 2;
  localparam integer QB_DMA = 3;
  localparam integer QB_RPT = 4;
  localparam [2:0] OWN_CUR = 3'b001;
  localparam [2:0] OWN_ALL = 3'b111;
  localparam [1:0] SCNT_LAST = 2'd2;
  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 2)
  `BNF_ELAB_CHECK(g_chk_bf, NUM_BF >= 1)

  // ---------------------------------------------------------------- declarations
  // Stage A (bnf_rcv_evt_sel)
  wire [       6:0] a_g_req;
  wire [       6:0] a_g_sel;
  wire              a_fire;
  wire [       2:0] a_type;
  wire [SLOT_W-1:0] a_i0;
  wire [SLOT_W-1:0] a_i1;
  wire [ TAG_W-1:0] a_tag;
  wire [SLOT_W-1:0] a_slot;
  wire [       2:0] a_cw;
  wire [       1:0] a_code;
  wire [ DIE_W-1:0] a_die;
  wire [      19:0] a_row;
  wire              a_rvld;
  wire              a_ok;
  wire              a_rab;
  wire [       5:0] a_iter;
  wire [      15:0] a_flips;
  wire [       7:0] a_status;
  wire              a_bch;
  wire              a_bcms;
  // Stage B
  reg               b_valid_q;
  reg  [       2:0] b_type_q;
  reg  [SLOT_W-1:0] b_i0_q;
  reg  [SLOT_W-1:0] b_i1_q;
  reg  [ TAG_W-1:0] b_tag_q;
  reg  [SLOT_W-1:0] b_slot_q;
  reg  [       2:0] b_cw_q;
  reg  [       1:0] b_code_q;
  reg  [ DIE_W-1:0] b_die_q;
  reg  [      19:0] b_row_q;
  reg               b_rvld_q;
  reg               b_ok_q;
  reg               b_rab_q;
  reg  [       5:0] b_iter_q;
  reg  [      15:0] b_flips_q;
  reg  [       7:0] b_status_q;
  reg               b_bch_q;
  reg               b_bcms_q;
  // Stage C: event and context snapshot
  reg               c_valid_q;
  reg  [       2:0] c_type_q;
  reg  [SLOT_W-1:0] c_i0_q;
  reg  [ TAG_W-1:0] c_tag_q;
  reg  [SLOT_W-1:0] c_slot_q;
  reg  [       2:0] c_cw_q;
  reg  [       1:0] c_code_q;
  reg  [ DIE_W-1:0] c_die_q;
  reg  [      19:0] c_row_q;
  reg               c_rvld_q;
  reg               c_ok_q;
  reg               c_rab_q;
  reg  [       5:0] c_iter_q;
  reg  [      15:0] c_flips_q;
  reg  [       7:0] c_status_q;
  reg               c_bch_q;
  reg               c_bcms_q;
  reg  [ TAG_W-1:0] s_tag_q;
  reg  [       2:0] s_cw_q;
  reg  [       1:0] s_code_q;
  reg  [ DIE_W-1:0] s_die_q;
  reg  [      19:0] s_row_q;
  reg  [SLOT_W-1:0] s_cur_q;
  reg  [SLOT_W-1:0] s_sa_q;
  reg  [SLOT_W-1:0] s_sb_q;
  reg  [       2:0] s_own_q;
  reg  [       3:0] s_step_q;
  reg               s_rsoft_q;
  reg  [       3:0] s_oset_q;
  reg  [       1:0] s_scnt_q;
  reg  [       2:0] s_tier_q;
  reg  [       5:0] s_iter_q;
  reg  [      15:0] s_flips_q;
  reg               s_crc_q;
  reg               s_bch_q;
  // Stage C decisions
  wire              d_ab;
  wire              d_ab_new;
  wire              d_new;
  wire              d_rr_hard;
  wire              d_rr_soft;
  wire              d_soft_end;
  wire              d_hard_ab;
  wire              d_hard_mv;
  wire              d_soft_ab_mid;
  wire              d_soft_ab_end;
  wire              d_soft_st1;
  wire              d_soft_st2;
  wire              d_soft_mv;
  wire              d_bf;
  wire              d_ms;
  wire              d_bf_ab;
  wire              d_ms_ab;
  wire              d_bf_ok;
  wire              d_bf_fail;
  wire              d_ms_soft;
  wire              d_ms_ok;
  wire              d_ms_fail;
  wire              d_ms_unc;
  wire              d_ms_retry;
  wire              d_ms_tosoft;
  wire              d_bf_bch;
  wire              d_ms_bch;
  wire              d_bc;
  wire              d_bc_ab;
  wire              d_bc_ok;
  wire              d_bc_bf_fail;
  wire              d_bc_ms_fail;
  wire              d_msf;
  wire              d_ds;
  wire              d_rpt_abort;
  wire              d_drop_fail;
  wire [       7:0] d_drop_st;
  wire              d_rpt;
  wire              d_move;
  wire              d_open;
  wire [       6:0] d_iter_max;
  wire [      16:0] d_flips_sum;
  reg  [SLOT_W-1:0] d_idx;
  reg  [       2:0] d_own;
  reg  [       1:0] d_phase;
  reg  [       1:0] d_scnt;
  reg  [       2:0] d_tier;
  reg  [       7:0] d_status;
  reg  [SLOT_W-1:0] d_fa_slot;

  // ---------------------------------------------------------------- stage A
  bnf_rcv_evt_sel #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .NUM_BF     (NUM_BF),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_sel (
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
      .ph_cw_slot_live  (ph_cw_slot_live),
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
      .dd_valid         (dd_valid),
      .dd_ready         (dd_ready),
      .dd_ctx           (dd_ctx),
      .b_valid          (b_valid_q),
      .b_i0             (b_i0_q),
      .b_i1             (b_i1_q),
      .a_g_req          (a_g_req),
      .a_g_sel          (a_g_sel),
      .a_fire           (a_fire),
      .a_type           (a_type),
      .a_i0             (a_i0),
      .a_i1             (a_i1),
      .a_tag            (a_tag),
      .a_slot           (a_slot),
      .a_cw             (a_cw),
      .a_code           (a_code),
      .a_die            (a_die),
      .a_row            (a_row),
      .a_rvld           (a_rvld),
      .a_ok             (a_ok),
      .a_rab            (a_rab),
      .a_iter           (a_iter),
      .a_flips          (a_flips),
      .a_status         (a_status),
      .a_bch            (a_bch),
      .a_bcms           (a_bcms)
  );

  // ---------------------------------------------------------------- stage B
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_fire;
      c_valid_q <= b_valid_q;
    end
  end

  always @(posedge clk) begin
    if (a_fire) begin
      b_type_q   <= a_type;
      b_i0_q     <= a_i0;
      b_i1_q     <= a_i1;
      b_tag_q    <= a_tag;
      b_slot_q   <= a_slot;
      b_cw_q     <= a_cw;
      b_code_q   <= a_code;
      b_die_q    <= a_die;
      b_row_q    <= a_row;
      b_rvld_q   <= a_rvld;
      b_ok_q     <= a_ok;
      b_rab_q    <= a_rab;
      b_iter_q   <= a_iter;
      b_flips_q  <= a_flips;
      b_status_q <= a_status;
      b_bch_q    <= a_bch;
      b_bcms_q   <= a_bcms;
    end
  end

  assign cb_idx = b_i0_q;

  // Stage C registers: the event and the context record read in stage B.
  always @(posedge clk) begin
    if (b_valid_q) begin
      c_type_q   <= b_type_q;
      c_i0_q     <= b_i0_q;
      c_tag_q    <= b_tag_q;
      c_slot_q   <= b_slot_q;
      c_cw_q     <= b_cw_q;
      c_code_q   <= b_code_q;
      c_die_q    <= b_die_q;
      c_row_q    <= b_row_q;
      c_rvld_q   <= b_rvld_q;
      c_ok_q     <= b_ok_q;
      c_rab_q    <= b_rab_q;
      c_iter_q   <= b_iter_q;
      c_flips_q  <= b_flips_q;
      c_status_q <= b_status_q;
      c_bch_q    <= b_bch_q;
      c_bcms_q   <= b_bcms_q;
      s_tag_q    <= cb_tag;
      s_cw_q     <= cb_cw;
      s_code_q   <= cb_code;
      s_die_q    <= cb_die;
      s_row_q    <= cb_row;
      s_cur_q    <= cb_cur;
      s_sa_q     <= cb_sa;
      s_sb_q     <= cb_sb;
      s_own_q    <= cb_own;
      s_step_q   <= cb_step;
      s_rsoft_q  <= cb_rsoft;
      s_oset_q   <= cb_oset;
      s_scnt_q   <= cb_scnt;
      s_tier_q   <= cb_tier;
      s_iter_q   <= cb_iter;
      s_flips_q  <= cb_flips;
      s_crc_q    <= cb_crc;
      s_bch_q    <= cb_bch;
    end
  end

  // ---------------------------------------------------------------- stage C: decisions
  assign cc_idx = c_i0_q;

  // Aborted: the context's bit read now (marks up to the last cycle) or an abort pulse now.
  assign d_ab = cc_aborted || (qm_abort_valid && (qm_abort_tag == s_tag_q));
  assign d_ab_new = qm_abort_valid && (qm_abort_tag == c_tag_q);

  // Arrivals
  assign d_new = c_valid_q && (c_type_q == EV_ARR) && !c_rvld_q;
  assign d_rr_hard = c_valid_q && (c_type_q == EV_ARR) && c_rvld_q && !s_rsoft_q;
  assign d_rr_soft = c_valid_q && (c_type_q == EV_ARR) && c_rvld_q && s_rsoft_q;
  assign d_soft_end = (s_scnt_q == SCNT_LAST);
  assign d_hard_ab = d_rr_hard && d_ab;
  assign d_hard_mv = d_rr_hard && !d_ab;
  assign d_soft_ab_mid = d_rr_soft && d_ab && !d_soft_end;
  assign d_soft_ab_end = d_rr_soft && d_ab && d_soft_end;
  assign d_soft_st1 = d_rr_soft && !d_ab && (s_scnt_q == 2'd0);
  assign d_soft_st2 = d_rr_soft && !d_ab && (s_scnt_q == 2'd1);
  assign d_soft_mv = d_rr_soft && !d_ab && d_soft_end;

  // Decoder results: a soft min-sum job is one whose context reached tier 3.
  assign d_bf = c_valid_q && (c_type_q == EV_BF);
  assign d_ms = c_valid_q && (c_type_q == EV_MS);
  // A decoder result of a job ended by abort (bf_res_abort, ms_res_abort) counts as aborted.
  assign d_bf_ab = d_bf && (d_ab || c_rab_q);
  // A result whose correction job went to the BCH engine (c_bch_q) waits for the engine.
  assign d_bf_bch = d_bf && !d_bf_ab && c_bch_q;
  assign d_bf_ok = d_bf && !d_bf_ab && !c_bch_q && c_ok_q;
  assign d_bf_fail = (d_bf && !d_bf_ab && !c_bch_q && !c_ok_q) || d_bc_bf_fail;
  assign d_ms_soft = d_ms && (s_tier_q == TIER_SOFT);
  assign d_ms_ab = d_ms && (d_ab || c_rab_q);
  assign d_ms_bch = d_ms && !d_ms_ab && c_bch_q;
  assign d_ms_ok = d_ms && !d_ms_ab && !c_bch_q && c_ok_q;
  assign d_ms_fail = d_ms && !d_ms_ab && !c_bch_q && !c_ok_q;
  // Engine results: success as a decoder success with the BCH flag; failure as the failure of
  // the decoder whose result it followed; an aborted context reports ABORTED.
  assign d_bc = c_valid_q && (c_type_q == EV_BC);
  assign d_bc_ab = d_bc && d_ab;
  assign d_bc_ok = d_bc && !d_ab && c_ok_q;
  assign d_bc_bf_fail = d_bc && !d_ab && !c_ok_q && !c_bcms_q;
  assign d_bc_ms_fail = d_bc && !d_ab && !c_ok_q && c_bcms_q;
  // A min-sum failure, from the decoder or from the engine after a min-sum result; a soft job
  // is one whose context reached tier 3 (its extra slots were freed at the decoder's result).
  assign d_msf = d_ms_fail || d_bc_ms_fail;
  assign d_ms_unc = d_msf && (s_tier_q == TIER_SOFT);
  assign d_ms_retry = d_msf && (s_tier_q != TIER_SOFT) && (s_step_q < cfg_retry_steps);
  assign d_ms_tosoft = d_msf && (s_tier_q != TIER_SOFT) && !(s_step_q < cfg_retry_steps);
  assign d_ds = c_valid_q && (c_type_q == EV_DS);

  // Reports
  // A re-read the scheduler removed for an aborted context ends it ABORTED; removed for any other
  // reason the codeword reports the drop's status (TIMEOUT, DIE_OFFLINE as the scheduler gives
  // it; a drop status of OK would claim data that was never decoded and is reported UNCORR).
  assign d_rpt_abort = d_hard_ab || d_soft_ab_end || d_bf_ab || d_ms_ab || d_bc_ab
      || (c_valid_q && ((c_type_q == EV_DROP && d_ab) || c_type_q == EV_ABQ));
  assign d_drop_fail = c_valid_q && (c_type_q == EV_DROP) && !d_ab;
  assign d_drop_st = (c_status_q == ST_OK) ? ST_UNCORR : c_status_q;
  assign d_rpt = d_rpt_abort || d_ms_unc || d_drop_fail || d_ds;
  assign d_move = d_hard_mv || d_soft_mv;
  assign d_open = d_new || d_move;

  // History
  assign d_iter_max = (c_iter_q > s_iter_q) ? {1'b0, c_iter_q} : {1'b0, s_iter_q};
  assign d_flips_sum = {1'b0, s_flips_q} + {1'b0, c_flips_q};

  // ---------------------------------------------------------------- stage C: record
  // Written index: the arriving slot for a first read or a hard re-read, the first soft slot
  // when a soft read completes, else the event's context.
  always @* begin
    if (d_new || d_hard_mv) begin
      d_idx = c_slot_q;
    end else if (d_soft_mv) begin
      d_idx = s_sa_q;
    end else begin
      d_idx = c_i0_q;
    end
  end

  // Slots the context owns: current (bit 0) and the two extra soft slots (bits 1, 2).
  always @* begin
    if (d_new || d_hard_mv) begin
      d_own = OWN_CUR;
    end else if (d_soft_mv) begin
      d_own = OWN_ALL;
    end else if (d_soft_st1) begin
      d_own = s_own_q | 3'b010;
    end else if (d_soft_st2) begin
      d_own = s_own_q | 3'b100;
    end else if (d_ms_soft) begin
      d_own = s_own_q & OWN_CUR;
    end else if (d_ds) begin
      d_own = 3'b000;
    end else begin
      d_own = s_own_q;
    end
  end

  always @* begin
    if (d_rpt) begin
      d_phase = PH_REPORT;
    end else if (d_ms_retry || d_ms_tosoft || d_soft_ab_mid || d_soft_st1 || d_soft_st2) begin
      d_phase = PH_WAIT;
    end else if (d_bf_bch || d_ms_bch) begin
      d_phase = PH_BCH;
    end else begin
      d_phase = PH_ACTIVE;
    end
  end

  always @* begin
    if (d_new || d_ms_tosoft) begin
      d_scnt = 2'd0;
    end else if (d_rr_soft) begin
      d_scnt = s_scnt_q + 2'd1;
    end else begin
      d_scnt = s_scnt_q;
    end
  end

  always @* begin
    if (d_new) begin
      d_tier = TIER_BF;
    end else if (d_hard_mv) begin
      d_tier = TIER_RETRY;
    end else if (d_soft_mv) begin
      d_tier = TIER_SOFT;
    end else if (d_bf_fail && (s_tier_q == TIER_BF)) begin
      d_tier = TIER_MS_HARD;
    end else begin
      d_tier = s_tier_q;
    end
  end

  always @* begin
    if (d_rpt_abort) begin
      d_status = ST_ABORTED;
    end else if (d_ms_unc) begin
      d_status = ST_UNCORR;
    end else if (d_drop_fail) begin
      d_status = d_drop_st;
    end else if (d_ds) begin
      d_status = c_status_q;
    end else begin
      d_status = ST_OK;
    end
  end

  assign cx_wr_en = c_valid_q;
  assign cx_wr_idx = d_idx;
  assign cx_wr_open = d_open;
  assign cx_wr_abort = d_new && d_ab_new;
  assign cx_wr_tag = d_new ? c_tag_q : s_tag_q;
  assign cx_wr_cw = d_new ? c_cw_q : s_cw_q;
  assign cx_wr_code = d_new ? c_code_q : s_code_q;
  assign cx_wr_die = d_new ? c_die_q : s_die_q;
  assign cx_wr_row = d_new ? c_row_q : s_row_q;
  assign cx_wr_cur = d_open ? d_idx : s_cur_q;
  assign cx_wr_sa = d_soft_st1 ? c_slot_q : (d_soft_mv ? s_sb_q : s_sa_q);
  assign cx_wr_sb = (d_soft_st2 || d_soft_mv) ? c_slot_q : s_sb_q;
  assign cx_wr_own = d_own;
  assign cx_wr_phase = d_phase;
  assign cx_wr_step = d_new ? 4'd0 : (d_ms_retry ? s_step_q + 4'd1 : s_step_q);
  assign cx_wr_rsoft = d_ms_tosoft || (!d_new && !d_ms_retry && s_rsoft_q);
  assign cx_wr_oset = d_ms_retry ? s_step_q : (d_new ? OSET_DEFAULT : s_oset_q);
  assign cx_wr_scnt = d_scnt;
  assign cx_wr_tier = d_tier;
  assign cx_wr_iter = d_new ? 6'd0 : ((d_bf || d_ms) ? d_iter_max[5:0] : s_iter_q);
  assign cx_wr_flips  = d_new ? 16'd0
      : (d_bf ? (d_flips_sum[16] ? 16'hFFFF : d_flips_sum[15:0]) : s_flips_q);
  assign cx_wr_crc = d_new ? 1'b0 : (d_ds ? (c_status_q == ST_UNCORR) : s_crc_q);
  assign cx_wr_bch = !d_new && (d_bc_ok || s_bch_q);
  assign cx_wr_status = d_status;

  // The context a codeword moves away from closes; its slot is freed.
  assign cx_cl_en = d_move;
  assign cx_cl_idx = c_i0_q;

  // ---------------------------------------------------------------- stage C: queues and frees
  assign q_push[QB_BF] = d_new || d_hard_mv;
  assign q_push[QB_MS] = d_bf_fail || d_soft_mv;
  assign q_push[QB_RD] = d_ms_retry || d_ms_tosoft;
  assign q_push[QB_DMA] = d_bf_ok || d_ms_ok || d_bc_ok;
  assign q_push[QB_RPT] = d_rpt;
  assign q_ctx = d_idx;

  // FA: an arriving slot of an aborted context, the old slot of a move, or the first extra slot
  // of a finished soft job; FB: the second extra slot of a finished soft job.
  always @* begin
    if (d_hard_ab || d_soft_ab_mid || d_soft_ab_end) begin
      d_fa_slot = c_slot_q;
    end else if (d_move) begin
      d_fa_slot = s_cur_q;
    end else begin
      d_fa_slot = s_sa_q;
    end
  end

  assign fa_push = d_hard_ab || d_soft_ab_mid || d_soft_ab_end || d_move || d_ms_soft;
  assign fa_slot = d_fa_slot;
  assign fb_push = d_ms_soft;
  assign fb_slot = s_sb_q;

  // ---------------------------------------------------------------- read-level tracking
  // A ladder re-read's codeword decoded (bit-flip or hard min-sum on retry step k, the current
  // read's offset set being k): the channel sequencer may move the tracked offset to that step.
  reg              rl_upd_vld_q;
  reg  [DIE_W-1:0] rl_upd_die_q;
  reg  [      3:0] rl_upd_grp_q;
  reg  [      2:0] rl_upd_step_q;
  wire             rl_upd_go;

  assign rl_upd_go = (d_bf_ok || d_ms_ok || d_bc_ok) && (s_tier_q == TIER_RETRY) && !s_oset_q[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rl_upd_vld_q <= 1'b0;
    end else begin
      rl_upd_vld_q <= rl_upd_go;
    end
  end

  always @(posedge clk) begin
    if (rl_upd_go) begin
      rl_upd_die_q  <= s_die_q;
      rl_upd_grp_q  <= s_row_q[19:16];
      rl_upd_step_q <= s_oset_q[2:0];
    end
  end

  assign rl_upd_valid = rl_upd_vld_q;
  assign rl_upd_die   = rl_upd_die_q;
  assign rl_upd_grp   = rl_upd_grp_q;
  assign rl_upd_step  = rl_upd_step_q;

  // The upper bit of the iteration maximum is not needed; the group requests and grants are
  // for the checker.
  wire ev_unused;
  assign ev_unused = ^{d_iter_max[6], a_g_req, a_g_sel};

endmodule
