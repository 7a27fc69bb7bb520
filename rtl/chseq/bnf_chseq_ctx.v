// bnf_chseq_ctx: one operation engine of the channel sequencer (two per die).
//
// Function: holds one die operation and walks its sequence of segments (specification:
//   "Channel sequencer"): requests the bus for a segment (cx_req, class cx_req_hi), waits for
//   the segment's SYNC or status bytes, watches ready/busy or polls status, supervises the busy
//   time, resets the die and retries after a time-out, reserves slots before a data-out, and
//   reports its done. It also resolves a suspend (holding the operation in CX_SUSP) or
//   withdraws it when no read waits for the die any more (holding back the channel's data
//   grants while it is ready to act on it, cx_susp_hold), runs the resume, runs the two planes
//   of a multi-plane operation (first plane in the multi-plane form, then per-plane status
//   reads or data-outs) and the reads of a cache-read chain.
// Handshakes: op_ld only while idle; al_req/al_n held until al_acc, or withdrawn with al_wd (a
//   first read that gives its die back); fr_req/fr_slot held until fr_ack; dn_req and the dn_*
//   fields held until dn_ack; cx_req held until cx_gnt.
// Latency: op_ld to the first bus request: 3 cycles (two column shift-and-add steps).
// Parts: operation registers (bnf_chseq_ctx_op), flow decisions (bnf_chseq_ctx_flow), busy
//   supervision (bnf_chseq_ctx_busy), slot list (bnf_chseq_ctx_slot), suspend bookkeeping
//   (bnf_chseq_ctx_susp), result and report fields (bnf_chseq_ctx_rpt); the state register,
//   the die state updates and the request and done outputs are here.
// Timing: outputs are registers or small muxes of registers.
`include "bnf_assert.vh"

module bnf_chseq_ctx #(
    parameter integer NUM_TAGS  = 64,
    parameter integer BUF_SLOTS = 128,
    parameter integer NUM_CODES = 4
) (
    // clock and reset
    input  wire                           clk,
    input  wire                           rst_n,
    // operation load (only while idle)
    input  wire                           op_ld,
    input  wire [                    3:0] op_kind,
    input  wire [   $clog2(NUM_TAGS)-1:0] op_tag,
    input  wire [                   19:0] op_row,
    input  wire [                    2:0] op_cw_start,
    input  wire [                    3:0] op_cw_cnt,
    input  wire [                    1:0] op_code,
    input  wire [                    3:0] op_oset,
    input  wire [                    1:0] op_nreads,
    input  wire [  $clog2(BUF_SLOTS)-1:0] op_rctx,
    input  wire                           op_rctx_vld,
    input  wire [                    7:0] op_faddr,
    input  wire [                   31:0] op_fdata,
    input  wire [8*$clog2(BUF_SLOTS)-1:0] op_slots,
    input  wire                           op_mp,
    input  wire [                    1:0] op_cache,
    input  wire [   $clog2(NUM_TAGS)-1:0] op_tag2,
    input  wire [                   19:0] op_row2,
    input  wire [                    2:0] op_cw_start2,
    input  wire [                    3:0] op_cw_cnt2,
    input  wire [8*$clog2(BUF_SLOTS)-1:0] op_slots2,
    input  wire [                   19:0] op_nrow,
    input  wire                           op_nrow_vld,
    // suspend and resume of the held program or erase (aux_tag: the suspend or resume op)
    input  wire                           susp_ld,
    input  wire                           resume_go,
    input  wire [   $clog2(NUM_TAGS)-1:0] aux_tag,
    input  wire                           gate,
    // die state
    input  wire                           die_ofs_known,
    input  wire [                    3:0] die_ofs,
    input  wire                           die_offline,
    input  wire                           die_reset_other,
    input  wire                           die_ch_open,
    input  wire [                   19:0] die_ch_row,
    // a re-read or soft read of this die waits at the head of its queue in the scheduler
    input  wire                           rr_wait,
    // a read waits for this die at the head of one of its read queues in the scheduler
    // (sd_rd_wait, registered): a pending suspend finding it clear is withdrawn
    input  wire                           rd_wait,
    output wire                           upd_ch_set,
    output wire [                   19:0] upd_ch_row,
    output wire                           upd_ch_clr,
    output wire                           upd_ofs,
    output wire [                    3:0] upd_ofs_val,
    output wire                           upd_unknown,
    output wire                           upd_reset,
    output wire                           upd_offline_set,
    output wire                           upd_offline_clr,
    // code table: CW_BYTES per code
    input  wire [       NUM_CODES*16-1:0] code_cwb,
    // configuration
    input  wire                           cfg_poll_mode,
    input  wire [                    7:0] cfg_t_wb,
    input  wire [                   15:0] cfg_poll_interval,
    input  wire [                   15:0] cfg_to_read,
    input  wire [                   15:0] cfg_to_prog,
    input  wire [                   15:0] cfg_to_erase,
    input  wire [                   15:0] cfg_to_other,
    input  wire [                    3:0] cfg_retry_max,
    input  wire [                    2:0] cfg_stat_susp_bit,
    input  wire [                   11:0] cfg_soft_set,
    input  wire [                    7:0] cfg_feat_read_offset,
    input  wire [                    3:0] cfg_rlt_num,
    // abort broadcast (a sweep stops at its next read boundary)
    input  wire                           qm_abort_valid,
    input  wire [   $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    // read-level sweep: the channel's sweep token, the start (and restart) of the collection,
    // the request for the valley result with the sweep's fields, the result
    input  wire                           sw_tok,
    output wire                           sw_tok_req,
    output wire                           sw_hold,
    output wire                           sw_start,
    output wire                           sw_go,
    output wire [                    3:0] sw_n,
    output wire [                    3:0] sw_grp,
    output wire                           sw_apply,
    input  wire                           sw_res_valid,
    input  wire [                    7:0] sw_res_status,
    input  wire [                   31:0] sw_res_w1,
    // time base and ready/busy of this die
    input  wire                           tick,
    input  wire                           rb_n,
    // bus request and the segment's fields
    output wire                           cx_req,
    output wire                           cx_req_hi,
    input  wire                           cx_gnt,
    input  wire                           cx_seg_end,
    // a data segment of the channel is granted and its closing SYNC is outstanding
    input  wire                           data_busy,
    output wire [                    3:0] cx_seg,
    output wire                           cx_ofs,
    output wire                           cx_swp,
    output wire                           cx_mpf,
    output wire [                    3:0] cx_ofs_idx,
    output wire [                   19:0] cx_row,
    output wire [                   15:0] cx_col,
    output wire [                    2:0] cx_cw_first,
    output wire [                    3:0] cx_cw_n,
    output wire [                    2:0] cx_slot_base,
    output wire [8*$clog2(BUF_SLOTS)-1:0] cx_slots,
    output wire [   $clog2(NUM_TAGS)-1:0] cx_tag,
    output wire [                    1:0] cx_code,
    output wire [  $clog2(BUF_SLOTS)-1:0] cx_rctx,
    output wire                           cx_rctx_vld,
    output wire [                   15:0] cx_nwords,
    output wire [                    7:0] cx_faddr,
    output wire [                   31:0] cx_fdata,
    // routed returns
    input  wire                           ev_sync,
    input  wire                           ev_st,
    input  wire [                    7:0] ev_st_data,
    input  wire                           ev_st_last,
    input  wire                           ev_crc,
    input  wire                           ev_crc_ok,
    output wire [                    3:0] cx_crc_cnt,
    output wire                           cx_crc_bad,
    // slot reservation
    output wire                           al_req,
    output wire [                    3:0] al_n,
    output wire                           al_wd,
    input  wire                           al_acc,
    input  wire                           agnt_vld,
    input  wire [  $clog2(BUF_SLOTS)-1:0] agnt_slot,
    // return of reserved slots that will not be filled
    output wire                           fr_req,
    output wire [  $clog2(BUF_SLOTS)-1:0] fr_slot,
    input  wire                           fr_ack,
    // done
    output wire                           dn_req,
    output wire [                    3:0] dn_kind,
    output wire [   $clog2(NUM_TAGS)-1:0] dn_tag,
    output wire [   $clog2(NUM_TAGS)-1:0] dn_tag2,
    output wire                           dn_mp,
    output wire [                    7:0] dn_status,
    output wire [                   31:0] dn_data,
    output wire                           dn_offline,
    output wire                           dn_susp_done,
    input  wire                           dn_ack,
    // engine status
    output wire                           cx_busy,
    output wire [                    3:0] cx_kind,
    output wire                           cx_holds_pe,
    output wire                           cx_suspended,
    output wire                           cx_resolving,
    // the suspend is withdrawn (pulse): the die's active engine becomes this one again
    output wire                           cx_susp_wd,
    // ready to act on a suspend since the cycle before (a register): the bus arbiter grants no
    // data segment meanwhile
    output wire                           cx_susp_hold,
    output wire [          NUM_CODES-1:0] cx_code_busy,
    // the per-plane status reads of a multi-plane program or erase are under way: the bus
    // arbiter grants no data segment meanwhile
    output wire                           cx_st_pend
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_chseq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam [1:0] RQ_TICKS = 2'd2;  // prescaler ticks before a refused first read gives back

  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 4)

  // ---------------------------------------------------------------- state registers
  reg  [         3:0] cx_state_q;
  reg  [         3:0] cx_seg_q;
  reg  [         1:0] cx_rq_age_q;  // prescaler ticks seen while a first read waits for slots

  // ---------------------------------------------------------------- operation registers
  wire [         3:0] cx_bseg_q;  // busy-making segment being waited for
  wire [         3:0] cx_kind_q;
  wire                cx_mp_q;
  wire                cx_soft_q;
  wire [         1:0] cx_cache_q;
  wire                cx_rnd_q;  // the next SEG_CACHE is the random form (00h, address, 31h)
  wire                cx_close_q;  // the first segment is the 3Fh that closes a chain left open
  wire                cx_arnd_q;  // the read-ahead 31h takes the random form (address nrow)
  wire                cx_plane_q;
  wire [         1:0] cx_sub_q;  // sub-read of a soft read
  wire                cx_recov_q;  // busy wait of a time-out reset
  wire [         3:0] cx_retry_q;
  wire                cx_mpc_q;  // plane one of a multi-plane operation is held in the die
  wire                cx_post_q;  // both planes started: per-plane status reads or data-outs
  wire                cx_sel_q;  // plane of the per-plane status read or data-out
  wire [         3:0] cx_crc_cnt_q;
  wire                cx_crc_bad_q;
  wire [   TAG_W-1:0] cx_tag_q;
  wire [   TAG_W-1:0] cx_tag2_q;
  wire [        19:0] cx_row_q;
  wire [         3:0] cx_cnt_q;
  wire [         3:0] cx_cnt2_q;
  wire [         1:0] cx_code_q;
  wire [         3:0] cx_oset_q;
  wire [  SLOT_W-1:0] cx_rctx_q;
  wire                cx_rctx_vld_q;
  wire [         7:0] cx_faddr_q;
  wire [        31:0] cx_fdata_q;

  // ---------------------------------------------------------------- derived values
  wire                w_ld;  // operation load
  wire [        19:0] w_row;
  wire [   TAG_W-1:0] w_tag;
  wire [         2:0] w_cws;
  wire [         3:0] w_cnt;
  wire [        15:0] w_nwords;
  wire [        15:0] w_col;
  wire [        19:0] w_arow;  // read-ahead row of a chained read
  wire                w_pf;  // the read-ahead command in the random form (address nrow)
  wire [         3:0] w_want_raw;
  wire [         3:0] w_want;
  wire                w_need_ofs;
  wire                w_pe;
  wire                w_tmp;  // a multi-plane program, erase or read (not a soft read)
  wire                w_psel;  // plane whose fields the segment uses
  wire                w_pcs;  // the per-plane status read or data-out of plane one is next
  wire                w_seg_hi;
  wire                w_seg_busy;
  wire                w_busy_seg_end;  // a busy-making segment has been emitted
  wire                w_rq_go;  // a first read refused its slots gives its die back
  wire                w_sp_ready;  // ready to act on a pending suspend

  // ---------------------------------------------------------------- read-level sweep
  wire                sw_is;
  wire [         2:0] sw_k;
  wire                sw_last;
  wire                sw_none;
  wire                sw_abt;
  wire [         7:0] sw_status;
  wire [        31:0] sw_w1;
  wire                f_sw_adv;
  wire                f_sw_done;
  reg                 sw_done_q;  // the sweep's reads ended: its result is requested
  reg                 sw_in_q;  // the engine was in CX_SWRES in the cycle before

  // ---------------------------------------------------------------- flow decisions
  wire [         3:0] f_state_nxt;
  wire [         3:0] f_seg_nxt;
  wire                f_ready;  // the busy wait ended with the die ready
  wire                f_status_chk;  // check the fail bit of the status byte
  wire                f_finish;  // the operation ended: free leftovers, dones
  wire                f_retry;  // restart after a successful time-out reset
  wire                f_recov_set;
  wire                f_recov_clr;
  wire                f_fail;  // record f_fail_code
  wire [         7:0] f_fail_code;
  wire                f_offline;  // the die goes offline
  wire                f_enter_busy;
  wire                f_sub_adv;
  wire                f_plane_adv;
  wire                f_susp_run_set;
  wire                f_susp_wd;  // suspend op withdrawn: no read waits any more
  wire                f_susp_resolved;  // suspend op resolved as suspended
  wire                f_susp_finished;  // suspend op resolved as already finished
  wire                f_aux;  // go to CX_DONE_AUX
  wire                f_aux_res;
  wire [         3:0] f_aux_ret;
  wire                f_free_start;
  wire                f_free_one;  // the release walk starts with plane one's slot list
  wire                f_free_two;  // and takes plane two's never-sent slots
  wire                f_mp_adv;  // plane one of a multi-plane operation taken by the die
  wire                f_post_start;  // start the per-plane status reads or data-outs
  wire                f_sel_adv;  // on to plane two's status read or data-out
  wire                f_fail_all;  // the failure hits both planes (plane one was dropped)
  wire                f_retry_mp;  // a retry starts again from plane one
  wire                f_first;  // the operation's first segment is chosen (load or retry)
  wire                f_rnd;  // the first SEG_CACHE of the read is the random form
  wire                f_rnd_clr;
  wire                f_close;  // the first segment is the close of a chain left open
  wire                f_close_clr;  // the close ended: the operation's own sequence starts
  wire                f_ch_set;  // this read's 31h started the read-ahead of the next row
  wire                f_ch_clr;  // its 3Fh ended the chain

  // ---------------------------------------------------------------- busy, slot, suspend parts
  wire                bt_timeout;
  wire                bt_rb_ready;
  wire                bt_poll_due;
  wire                bt_inbusy;
  wire [         3:0] sl_al_n;
  wire                sl_slots_got;
  wire                sl_gnt_last;
  wire [  SLOT_W-1:0] sl_fr_slot;
  wire                sl_fr_last;
  wire [8*SLOT_W-1:0] sl_slots;
  wire                sp_pend;
  wire                sp_run;
  wire                sp_sent;
  wire                sp_hold;
  wire                sp_fin;
  wire                sp_wd;
  wire                sp_lost;
  wire                sp_aux_res;
  wire [         3:0] sp_aux_ret;
  wire [   TAG_W-1:0] sp_aux_tag;
  wire [         7:0] rp_result;
  wire                rp_offline;
  wire [        31:0] rp_data;

  // The busy timer's running flag is read by the bound checker only.
  wire                unused_ok = &{1'b0, bt_inbusy};

  // ---------------------------------------------------------------- field selection
  assign w_ld = op_ld && (cx_state_q == CX_IDLE);

  // Wanted read offset set. A soft sub-read's index of 8 or more is the power-on default; the
  // operation's set is 0 .. 7 (retry sets), 8 .. 14 (sweep-list entries of a tracked offset) or
  // the default.
  assign w_want_raw = cx_soft_q ? cfg_soft_set[cx_sub_q*4+:4] : cx_oset_q;
  assign w_want = (cx_soft_q && w_want_raw[3]) ? OSET_DEFAULT : w_want_raw;
  // A sweep's reads always send their offset set (the sweep-list entry of the read).
  assign w_need_ofs = sw_is || !die_ofs_known || (die_ofs != w_want);

  assign w_seg_hi   = (cx_seg_q == SEG_RDCMD) || (cx_seg_q == SEG_SUSPEND) ||
                      (cx_seg_q == SEG_RESUME) || (cx_seg_q == SEG_CACHE) ||
                      (cx_seg_q == SEG_CACHE_END);
  assign w_seg_busy = (cx_seg_q == SEG_RDCMD) || (cx_seg_q == SEG_PROG) ||
                      (cx_seg_q == SEG_ERASE) || (cx_seg_q == SEG_RESET) ||
                      (cx_seg_q == SEG_GETFEAT) || (cx_seg_q == SEG_SETFEAT) ||
                      (cx_seg_q == SEG_CACHE) || (cx_seg_q == SEG_CACHE_END);
  assign w_busy_seg_end = (cx_state_q == CX_RUN) && cx_seg_end && w_seg_busy;

  // Ready to act on a pending suspend: the operation's main busy wait, the suspend not issued.
  // Not in a time-out reset or the close of a chain, nor in tDBSY or the reset after a CRC
  // mismatch: a suspend found finished there would take the tDBSY's or the reset's ready
  // status for the operation's. A function of registers only; registered again (sp_hold), it
  // is the engine's hold on the channel's data grants, read by the bus arbiter.
  assign w_sp_ready = (cx_state_q == CX_BUSY) && sp_pend && !sp_run && !cx_recov_q &&
                      !cx_close_q && w_pe && !(w_tmp && !cx_plane_q) &&
                      !((cx_bseg_q == SEG_PROG) && cx_crc_bad_q);

  // Give-back: a first read (not a re-read or soft read of a recovery context) whose slot
  // reservation has not been accepted for two prescaler ticks (1,024 to 2,048 cycles) while a
  // re-read of its die waits gives the die back (done with ST_REQUEUE): the recovery contexts
  // that hold the slots may need that re-read to free them. An acceptance in the same cycle
  // wins (the flow takes al_acc first).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_rq_age_q <= 2'd0;
    end else if (cx_state_q != CX_ALLOC) begin
      cx_rq_age_q <= 2'd0;
    end else if (tick && (cx_rq_age_q != RQ_TICKS)) begin
      cx_rq_age_q <= cx_rq_age_q + 2'd1;
    end
  end
  assign w_rq_go = (cx_state_q == CX_ALLOC) && (cx_kind_q == OPK_READ) && !cx_rctx_vld_q &&
                   rr_wait && (cx_rq_age_q == RQ_TICKS);

  // ---------------------------------------------------------------- operation registers
  bnf_chseq_ctx_op #(
      .NUM_TAGS (NUM_TAGS),
      .BUF_SLOTS(BUF_SLOTS),
      .NUM_CODES(NUM_CODES)
  ) u_op (
      .clk         (clk),
      .rst_n       (rst_n),
      .ld          (w_ld),
      .ld_kind     (op_kind),
      .ld_tag      (op_tag),
      .ld_row      (op_row),
      .ld_cw_start (op_cw_start),
      .ld_cw_cnt   (op_cw_cnt),
      .ld_code     (op_code),
      .ld_oset     (op_oset),
      .ld_nreads   (op_nreads),
      .ld_rctx     (op_rctx),
      .ld_rctx_vld (op_rctx_vld),
      .ld_faddr    (op_faddr),
      .ld_fdata    (op_fdata),
      .ld_mp       (op_mp),
      .ld_cache    (op_cache),
      .ld_tag2     (op_tag2),
      .ld_row2     (op_row2),
      .ld_cw_start2(op_cw_start2),
      .ld_cw_cnt2  (op_cw_cnt2),
      .ld_nrow     (op_nrow),
      .ld_nrow_vld (op_nrow_vld),
      .code_cwb    (code_cwb),
      .in_setup0   (cx_state_q == CX_SETUP0),
      .in_setup1   (cx_state_q == CX_SETUP1),
      .busy_seg_end(w_busy_seg_end),
      .seg         (cx_seg_q),
      .f_plane_adv (f_plane_adv),
      .f_retry_mp  (f_retry_mp),
      .f_sub_adv   (f_sub_adv),
      .f_retry     (f_retry),
      .f_recov_set (f_recov_set),
      .f_recov_clr (f_recov_clr),
      .f_first     (f_first),
      .f_rnd       (f_rnd),
      .f_rnd_clr   (f_rnd_clr),
      .f_close     (f_close),
      .f_close_clr (f_close_clr),
      .f_mp_adv    (f_mp_adv),
      .f_post_start(f_post_start),
      .f_sel_adv   (f_sel_adv),
      .ev_crc      (ev_crc),
      .ev_crc_ok   (ev_crc_ok),
      .op_kind     (cx_kind_q),
      .op_mp       (cx_mp_q),
      .op_soft     (cx_soft_q),
      .op_cache    (cx_cache_q),
      .op_rnd      (cx_rnd_q),
      .op_close    (cx_close_q),
      .op_plane    (cx_plane_q),
      .op_sub      (cx_sub_q),
      .op_recov    (cx_recov_q),
      .op_retry    (cx_retry_q),
      .op_mpc      (cx_mpc_q),
      .op_post     (cx_post_q),
      .op_sel      (cx_sel_q),
      .op_bseg     (cx_bseg_q),
      .op_crc_cnt  (cx_crc_cnt_q),
      .op_crc_bad  (cx_crc_bad_q),
      .op_tag      (cx_tag_q),
      .op_tag2     (cx_tag2_q),
      .op_row      (cx_row_q),
      .op_cnt      (cx_cnt_q),
      .op_cnt2     (cx_cnt2_q),
      .op_code     (cx_code_q),
      .op_oset     (cx_oset_q),
      .op_rctx     (cx_rctx_q),
      .op_rctx_vld (cx_rctx_vld_q),
      .op_faddr    (cx_faddr_q),
      .op_fdata    (cx_fdata_q),
      .op_arow     (w_arow),
      .op_arnd     (cx_arnd_q),
      .op_pe       (w_pe),
      .op_tmp      (w_tmp),
      .op_psel     (w_psel),
      .op_pcs      (w_pcs),
      .op_prow     (w_row),
      .op_ptag     (w_tag),
      .op_pcws     (w_cws),
      .op_pcnt     (w_cnt),
      .op_nwords   (w_nwords),
      .op_col      (w_col)
  );

  // ---------------------------------------------------------------- flow decisions
  bnf_chseq_ctx_flow u_flow (
      .cx_state         (cx_state_q),
      .cx_seg           (cx_seg_q),
      .cx_bseg          (cx_bseg_q),
      .cx_kind          (cx_kind_q),
      .cx_mp            (cx_mp_q),
      .cx_soft          (cx_soft_q),
      .cx_cache         (cx_cache_q),
      .cx_rnd           (cx_rnd_q),
      .cx_close         (cx_close_q),
      .cx_plane         (cx_plane_q),
      .cx_sub           (cx_sub_q),
      .cx_recov         (cx_recov_q),
      .cx_retry         (cx_retry_q),
      .cx_mpc           (cx_mpc_q),
      .cx_post          (cx_post_q),
      .cx_sel           (cx_sel_q),
      .cx_crc_bad       (cx_crc_bad_q),
      .cx_row           (cx_row_q),
      .cx_cnt2          (cx_cnt2_q),
      .cx_tmp           (w_tmp),
      .cx_pcs           (w_pcs),
      .sw_is            (sw_is),
      .sw_last          (sw_last),
      .sw_none          (sw_none),
      .sw_abt           (sw_abt),
      .sw_tok           (sw_tok),
      .sw_done          (sw_done_q),
      .sw_res_valid     (sw_res_valid),
      .op_ld            (op_ld),
      .op_kind          (op_kind),
      .resume_go        (resume_go),
      .sp_pend          (sp_pend),
      .sp_run           (sp_run),
      .sp_lost          (sp_lost),
      .sp_wd            (sp_wd),
      .sp_aux_ret       (sp_aux_ret),
      .sp_ready         (w_sp_ready),
      .sp_hold          (sp_hold),
      .sp_sent          (sp_sent),
      .rd_wait          (rd_wait),
      .data_busy        (data_busy),
      .die_offline      (die_offline),
      .die_ch_open      (die_ch_open),
      .die_ch_row       (die_ch_row),
      .cfg_poll_mode    (cfg_poll_mode),
      .cfg_retry_max    (cfg_retry_max),
      .cfg_stat_susp_bit(cfg_stat_susp_bit),
      .bt_timeout       (bt_timeout),
      .bt_rb_ready      (bt_rb_ready),
      .bt_poll_due      (bt_poll_due),
      .cx_gnt           (cx_gnt),
      .cx_seg_end       (cx_seg_end),
      .ev_sync          (ev_sync),
      .ev_st            (ev_st),
      .ev_st_data       (ev_st_data),
      .ev_st_last       (ev_st_last),
      .al_acc           (al_acc),
      .rq_go            (w_rq_go),
      .sl_slots_got     (sl_slots_got),
      .sl_gnt_last      (sl_gnt_last),
      .sl_fr_last       (sl_fr_last),
      .dn_ack           (dn_ack),
      .f_state_nxt      (f_state_nxt),
      .f_seg_nxt        (f_seg_nxt),
      .f_ready          (f_ready),
      .f_status_chk     (f_status_chk),
      .f_enter_busy     (f_enter_busy),
      .f_fail           (f_fail),
      .f_fail_code      (f_fail_code),
      .f_fail_all       (f_fail_all),
      .f_offline        (f_offline),
      .f_recov_set      (f_recov_set),
      .f_recov_clr      (f_recov_clr),
      .f_retry          (f_retry),
      .f_retry_mp       (f_retry_mp),
      .f_first          (f_first),
      .f_sub_adv        (f_sub_adv),
      .f_sw_adv         (f_sw_adv),
      .f_sw_done        (f_sw_done),
      .f_plane_adv      (f_plane_adv),
      .f_mp_adv         (f_mp_adv),
      .f_post_start     (f_post_start),
      .f_sel_adv        (f_sel_adv),
      .f_finish         (f_finish),
      .f_free_start     (f_free_start),
      .f_free_one       (f_free_one),
      .f_free_two       (f_free_two),
      .f_susp_run_set   (f_susp_run_set),
      .f_susp_wd        (f_susp_wd),
      .f_susp_resolved  (f_susp_resolved),
      .f_susp_finished  (f_susp_finished),
      .f_aux            (f_aux),
      .f_aux_res        (f_aux_res),
      .f_aux_ret        (f_aux_ret),
      .f_rnd            (f_rnd),
      .f_rnd_clr        (f_rnd_clr),
      .f_close          (f_close),
      .f_close_clr      (f_close_clr),
      .f_ch_set         (f_ch_set),
      .f_ch_clr         (f_ch_clr)
  );

  // ---------------------------------------------------------------- state register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_state_q <= CX_IDLE;
      cx_seg_q   <= SEG_RESET;
    end else begin
      cx_seg_q <= f_seg_nxt;
      if (f_plane_adv) begin
        cx_state_q <= CX_SETUP0;
      end else if (f_free_start) begin
        cx_state_q <= CX_FREE;
      end else if (f_finish) begin
        cx_state_q <= sp_pend ? CX_DONE_AUX : CX_DONE;
      end else if (f_aux) begin
        cx_state_q <= CX_DONE_AUX;
      end else begin
        cx_state_q <= f_state_nxt;
      end
    end
  end

  // ---------------------------------------------------------------- busy supervision
  bnf_chseq_ctx_busy u_busy (
      .clk              (clk),
      .rst_n            (rst_n),
      .bt_restart       (w_busy_seg_end),
      .bt_start         (f_enter_busy && (cx_state_q == CX_SYNC)),
      .bt_stop          (f_ready || f_recov_set || f_offline || f_fail || f_finish),
      .bt_enter         (f_enter_busy),
      // The done of a withdrawn suspend interrupts no busy wait: guard and poll interval count on.
      .bt_in_busy       ((cx_state_q == CX_BUSY) || ((cx_state_q == CX_DONE_AUX) && sp_wd)),
      .bt_hold          (cx_state_q == CX_SUSP),
      .bt_recov         (cx_recov_q),
      .bt_kind          ((cx_close_q || sw_is) ? OPK_READ : cx_kind_q),
      .tick             (tick),
      .rb_n             (rb_n),
      .cfg_poll_mode    (cfg_poll_mode),
      .cfg_t_wb         (cfg_t_wb),
      .cfg_poll_interval(cfg_poll_interval),
      .cfg_to_read      (cfg_to_read),
      .cfg_to_prog      (cfg_to_prog),
      .cfg_to_erase     (cfg_to_erase),
      .cfg_to_other     (cfg_to_other),
      .bt_timeout       (bt_timeout),
      .bt_rb_ready      (bt_rb_ready),
      .bt_poll_due      (bt_poll_due),
      .bt_inbusy        (bt_inbusy)
  );

  // ---------------------------------------------------------------- slot list and bookkeeping
  bnf_chseq_ctx_slot #(
      .BUF_SLOTS(BUF_SLOTS)
  ) u_slot (
      .clk          (clk),
      .rst_n        (rst_n),
      .sl_ld        (w_ld),
      .op_slots     (op_slots),
      .op_slots2    (op_slots2),
      .sl_plane_adv (f_plane_adv),
      .sl_soft      (cx_soft_q),
      .sl_sub       (cx_sub_q),
      .sl_cnt       ((w_tmp && cx_post_q) ? (cx_cnt_q + cx_cnt2_q) : w_cnt),
      .sl_cnt1      (cx_cnt_q),
      .sl_cnt2      (cx_cnt2_q),
      .sl_sel2      ((cx_kind_q == OPK_PROGRAM) && cx_plane_q),
      .sl_in_alloc  (cx_state_q == CX_ALLOC),
      .al_acc       (al_acc),
      .sl_in_gnt    (cx_state_q == CX_GNT),
      .agnt_vld     (agnt_vld),
      .agnt_slot    (agnt_slot),
      .sl_al_n      (sl_al_n),
      .sl_slots_got (sl_slots_got),
      .sl_gnt_last  (sl_gnt_last),
      .sl_free_start(f_free_start),
      .sl_fr_one    (f_free_one),
      .sl_fr_two    (f_free_two),
      .sl_in_free   (cx_state_q == CX_FREE),
      .fr_ack       (fr_ack),
      .sl_fr_slot   (sl_fr_slot),
      .sl_fr_last   (sl_fr_last),
      .sl_slots     (sl_slots)
  );

  // ---------------------------------------------------------------- suspend bookkeeping
  bnf_chseq_ctx_susp #(
      .NUM_TAGS(NUM_TAGS)
  ) u_susp (
      .clk           (clk),
      .rst_n         (rst_n),
      .susp_ld       (susp_ld),
      .sp_aux_ack    ((cx_state_q == CX_DONE_AUX) && dn_ack),
      .sp_run_set    (f_susp_run_set),
      .sp_resolved   (f_susp_resolved),
      .sp_finished   (f_susp_finished),
      .sp_abort      (f_recov_set),
      .sp_finish     (f_finish),
      .sp_wd_set     (f_susp_wd),
      .sp_lost_set   ((cx_state_q == CX_SUSP) && die_reset_other),
      .sp_ready      (w_sp_ready),
      .sp_aux        (f_aux),
      .sp_aux_res_nxt(f_aux_res),
      .sp_aux_ret_nxt(f_aux_ret),
      .sp_tag_ld     (susp_ld || (resume_go && (cx_state_q == CX_SUSP))),
      .aux_tag       (aux_tag),
      .sp_pend       (sp_pend),
      .sp_run        (sp_run),
      .sp_sent       (sp_sent),
      .sp_hold       (sp_hold),
      .sp_fin        (sp_fin),
      .sp_wd         (sp_wd),
      .sp_lost       (sp_lost),
      .sp_aux_res    (sp_aux_res),
      .sp_aux_ret    (sp_aux_ret),
      .sp_aux_tag    (sp_aux_tag)
  );

  // ---------------------------------------------------------------- read-level sweep
  bnf_chseq_ctx_swp #(
      .NUM_TAGS(NUM_TAGS)
  ) u_swp (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld            (w_ld),
      .cfg_rlt_num   (cfg_rlt_num),
      .busy          (cx_state_q != CX_IDLE),
      .kind          (cx_kind_q),
      .tag           (cx_tag_q),
      .qm_abort_valid(qm_abort_valid),
      .qm_abort_tag  (qm_abort_tag),
      .sw_first      (f_first),
      .sw_adv        (f_sw_adv),
      .sw_wait       (cx_state_q == CX_SWRES),
      .sw_res_valid  (sw_res_valid),
      .sw_res_status (sw_res_status),
      .sw_res_w1     (sw_res_w1),
      .sw_is         (sw_is),
      .sw_n          (sw_n),
      .sw_k          (sw_k),
      .sw_last       (sw_last),
      .sw_none       (sw_none),
      .sw_abt        (sw_abt),
      .sw_status     (sw_status),
      .sw_w1         (sw_w1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_done_q <= 1'b0;
      sw_in_q   <= 1'b0;
    end else begin
      sw_in_q <= (cx_state_q == CX_SWRES);
      if (w_ld) begin
        sw_done_q <= 1'b0;
      end else if (f_sw_done) begin
        sw_done_q <= 1'b1;
      end
    end
  end

  // The token is asked for in CX_SETUP1 and held until the engine is idle again; start pulses
  // with the first read's segment choice (also at a retry from the start), go in the first
  // cycle of CX_SWRES.
  assign sw_tok_req = (cx_state_q == CX_SETUP1) && sw_is && !sw_abt && !sw_tok;
  assign sw_hold    = sw_is && (cx_state_q != CX_IDLE);
  assign sw_start   = sw_is && f_first;
  assign sw_go      = (cx_state_q == CX_SWRES) && !sw_in_q;
  assign sw_grp     = cx_row_q[19:16];
  assign sw_apply   = cx_fdata_q[0];

  // ---------------------------------------------------------------- result and report fields
  bnf_chseq_ctx_rpt u_rpt (
      .clk           (clk),
      .rst_n         (rst_n),
      .rp_ld         (w_ld),
      .rp_ld_offline (die_offline && (op_kind != OPK_RESET)),
      .rp_fail       (f_fail),
      .rp_fail_code  (f_fail_code),
      .rp_status_chk (f_status_chk),
      .rp_prog       (cx_kind_q == OPK_PROGRAM),
      .rp_offline_set(f_offline),
      .rp_plane      (w_psel),
      .rp_all        (f_fail_all),
      .rp_mp         (w_tmp),
      .rp_p2         (cx_plane_q),
      .rp_seg_end    ((cx_state_q == CX_RUN) && cx_seg_end),
      .rp_st         ((cx_state_q == CX_ST) && ev_st),
      .rp_st_data    (ev_st_data),
      .rp_result     (rp_result),
      .rp_offline    (rp_offline),
      .rp_data       (rp_data)
  );

  // ---------------------------------------------------------------- outputs
  assign cx_req = (cx_state_q == CX_REQ) && (!gate || (cx_seg_q == SEG_RESUME));
  assign cx_req_hi = w_seg_hi;
  assign cx_seg = cx_seg_q;
  assign cx_ofs = w_need_ofs;
  // Multi-plane form: plane one's segment (32h, 11h, D1h) or a per-plane data-out (06h-E0h);
  // random form of SEG_CACHE: the page of row brought (cx_rnd_q) or the read-ahead of nrow.
  assign w_pf = (cx_seg_q == SEG_CACHE) && !cx_rnd_q && cx_arnd_q;
  assign cx_mpf = (w_tmp && (cx_post_q || !cx_plane_q)) || cx_rnd_q || w_pf;
  // A sweep's read k sends sweep-list entry k (cx_swp selects RLT_SET[k] in the generator,
  // entry 7 included, which has no offset set index of its own).
  assign cx_ofs_idx = sw_is ? {1'b1, sw_k} : w_want;
  assign cx_swp = sw_is;
  assign cx_row = w_pf ? w_arow : w_row;
  assign cx_col = w_col;
  assign cx_cw_first = w_cws;
  assign cx_cw_n = cx_soft_q ? 4'd1 : w_cnt;
  assign cx_slot_base = cx_soft_q ? {1'b0, cx_sub_q} :
                        ((cx_post_q && cx_sel_q) ? cx_cnt_q[2:0] : 3'd0);
  assign cx_slots = sl_slots;
  assign cx_tag = w_tag;
  assign cx_code = cx_code_q;
  assign cx_rctx = cx_rctx_q;
  assign cx_rctx_vld = cx_rctx_vld_q;
  assign cx_nwords = w_nwords;
  assign cx_faddr = cx_faddr_q;
  assign cx_fdata = cx_fdata_q;

  assign cx_crc_cnt = cx_crc_cnt_q;
  assign cx_crc_bad = cx_crc_bad_q;

  assign upd_ofs = (cx_state_q == CX_REQ) && cx_gnt && (cx_seg_q == SEG_RDCMD) && w_need_ofs &&
                   !sw_is;
  assign upd_ofs_val = w_want;
  // A die reset (FFh of a reset segment or of a program with a CRC mismatch) or a write of the
  // read offset feature makes the die's offset set unknown.
  assign upd_reset       = (cx_state_q == CX_RUN) && cx_seg_end &&
                           ((cx_seg_q == SEG_RESET) || ((cx_seg_q == SEG_PROG) && cx_crc_bad_q));
  // A sweep's read leaves the die at a sweep-list set that no offset set index names: unknown.
  assign upd_unknown     = upd_reset || ((cx_state_q == CX_RUN) && cx_seg_end &&
                           (cx_seg_q == SEG_SETFEAT) && (cx_faddr_q == cfg_feat_read_offset)) ||
                           ((cx_state_q == CX_REQ) && cx_gnt && (cx_seg_q == SEG_RDCMD) && sw_is);
  assign upd_offline_set = f_offline;
  assign upd_ch_set = f_ch_set;
  assign upd_ch_row = w_arow;
  // 3Fh (a chain's last read, or the close of a chain left open before another operation) and
  // a die reset close the chain.
  assign upd_ch_clr = f_ch_clr || upd_reset;
  assign upd_offline_clr = f_ready && !cx_recov_q && (cx_bseg_q == SEG_RESET) &&
                           (cx_kind_q == OPK_RESET);

  // A withdrawn request is not presented again (the lane drops it if it holds it).
  assign al_req = (cx_state_q == CX_ALLOC) && !w_rq_go;
  assign al_wd = w_rq_go;
  assign al_n = sl_al_n;

  assign fr_req = (cx_state_q == CX_FREE);
  assign fr_slot = sl_fr_slot;

  assign dn_req = (cx_state_q == CX_DONE) || (cx_state_q == CX_DONE_AUX);
  assign dn_kind      = (cx_state_q == CX_DONE_AUX) ? (sp_aux_res ? OPK_RESUME : OPK_SUSPEND) :
                                                      cx_kind_q;
  assign dn_tag = (cx_state_q == CX_DONE_AUX) ? sp_aux_tag : cx_tag_q;
  assign dn_tag2 = cx_tag2_q;
  assign dn_mp = (cx_state_q == CX_DONE) && cx_mp_q;
  // A sweep that ended its reads takes the valley result's status and word 1. A withdrawn
  // suspend's done is ABORTED; its susp_done is 0, as the operation does not finish between
  // the withdrawal and the done's acknowledge (sp_fin stays clear).
  assign dn_status = (cx_state_q == CX_DONE_AUX) ? (sp_wd ? ST_ABORTED : ST_OK) :
                     (sw_is && (rp_result == ST_OK)) ? sw_status : rp_result;
  assign dn_data = sw_is ? sw_w1 : rp_data;
  assign dn_offline = (cx_state_q == CX_DONE) && rp_offline;
  assign dn_susp_done = (cx_state_q == CX_DONE_AUX) && !sp_aux_res && sp_fin;

  assign cx_busy = (cx_state_q != CX_IDLE);
  assign cx_kind = cx_kind_q;
  // A program in CX_FREE has ended (plane one's CRC mismatch, offline in plane one, never sent
  // after its chain close): a suspend then completes at once (susp_done = 1) instead of marking
  // an operation that will not run again.
  assign cx_holds_pe  = (cx_state_q != CX_IDLE) && (cx_state_q != CX_FREE) &&
                        (cx_state_q != CX_DONE) && (cx_state_q != CX_DONE_AUX) &&
                        (cx_state_q != CX_SUSP) && w_pe && !sp_pend;
  assign cx_suspended = (cx_state_q == CX_SUSP);
  assign cx_resolving = sp_pend;
  assign cx_susp_wd = f_susp_wd;
  assign cx_susp_hold = sp_hold;
  assign cx_st_pend   = cx_post_q && w_pe && (cx_seg_q == SEG_POLL) &&
                        ((cx_state_q == CX_REQ) || (cx_state_q == CX_RUN) || (cx_state_q == CX_ST));

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CODES; gc = gc + 1) begin : g_code_busy
      assign cx_code_busy[gc] = (cx_state_q != CX_IDLE) && (cx_code_q == gc) &&
                                ((cx_kind_q == OPK_READ) || (cx_kind_q == OPK_PROGRAM) ||
                                 (cx_kind_q == OPK_SWEEP));
    end
  endgenerate

endmodule
