// bnf_chseq_ctx_flow: flow decisions of one sequencer engine.
//
// Function: from the engine's state, its operation registers and the events of this cycle
//   (grant, segment end, SYNC, status bytes, busy supervision, slot grants, done acknowledge,
//   suspend and resume), decides the next state and segment and the one-cycle events that the
//   engine's parts act on (f_*): the end of a busy wait, a status check, a failure, a time-out
//   reset and its retry, the plane advance of a multi-plane operation, the sub-reads of a soft
//   read, the suspend's start or withdrawal (no read waits any more; either only with the
//   engine's hold on the data grants in force and no data segment outstanding) and its
//   resolution, the chain updates of a cache read and the close of a chain left open (3Fh
//   before an operation outside the chain), and the finish with its slot release (plane two's
//   slots of a multi-plane program when plane one failed its CRC or took the die offline) and
//   dones (specification: "Channel sequencer", "Operation sequences", "Multi-plane commands",
//   "Cache reads", "Busy wait, polling and time-outs", "Suspend and resume").
// Handshakes: none; events are taken only in the state that expects them (the route FIFOs and
//   the engine's request ports guarantee that).
// Latency: combinational from registers and this cycle's events.
// Timing: a case on the 4-bit state with nested cases on the segment; the chain hit is a 20-bit
//   compare of two registers; the retry limit a 4-bit compare.
`include "bnf_assert.vh"

module bnf_chseq_ctx_flow (
    // engine state
    input  wire [ 3:0] cx_state,
    input  wire [ 3:0] cx_seg,
    input  wire [ 3:0] cx_bseg,
    // operation registers
    input  wire [ 3:0] cx_kind,
    input  wire        cx_mp,
    input  wire        cx_soft,
    input  wire [ 1:0] cx_cache,
    input  wire        cx_rnd,
    input  wire        cx_close,
    input  wire        cx_plane,
    input  wire [ 1:0] cx_sub,
    input  wire        cx_recov,
    input  wire [ 3:0] cx_retry,
    input  wire        cx_mpc,
    input  wire        cx_post,
    input  wire        cx_sel,
    input  wire        cx_crc_bad,
    input  wire [19:0] cx_row,
    input  wire [ 3:0] cx_cnt2,
    input  wire        cx_tmp,
    input  wire        cx_pcs,
    // read-level sweep: an OPK_SWEEP, its last read, no reads at all (n = 0), abort mark, the
    // channel's sweep token held, the reads ended (result requested), the result arrived
    input  wire        sw_is,
    input  wire        sw_last,
    input  wire        sw_none,
    input  wire        sw_abt,
    input  wire        sw_tok,
    input  wire        sw_done,
    input  wire        sw_res_valid,
    // operation load
    input  wire        op_ld,
    input  wire [ 3:0] op_kind,
    // suspend and resume
    input  wire        resume_go,
    input  wire        sp_pend,
    input  wire        sp_run,
    input  wire        sp_lost,
    input  wire        sp_wd,
    input  wire [ 3:0] sp_aux_ret,
    // ready to act on a pending suspend (main busy wait, suspend not issued), the same one
    // cycle before (the engine's hold on the channel's data grants), the suspend command has
    // gone to the bus for this suspend op before
    input  wire        sp_ready,
    input  wire        sp_hold,
    input  wire        sp_sent,
    // a read waits for the die in the scheduler (sd_rd_wait, registered); a data segment of the
    // channel is in the grant register, or granted and its closing SYNC is outstanding
    input  wire        rd_wait,
    input  wire        data_busy,
    // die state
    input  wire        die_offline,
    input  wire        die_ch_open,
    input  wire [19:0] die_ch_row,
    // configuration
    input  wire        cfg_poll_mode,
    input  wire [ 3:0] cfg_retry_max,
    input  wire [ 2:0] cfg_stat_susp_bit,
    // busy supervision
    input  wire        bt_timeout,
    input  wire        bt_rb_ready,
    input  wire        bt_poll_due,
    // bus and routed returns
    input  wire        cx_gnt,
    input  wire        cx_seg_end,
    input  wire        ev_sync,
    input  wire        ev_st,
    input  wire [ 7:0] ev_st_data,
    input  wire        ev_st_last,
    // slots and done
    input  wire        al_acc,
    input  wire        rq_go,
    input  wire        sl_slots_got,
    input  wire        sl_gnt_last,
    input  wire        sl_fr_last,
    input  wire        dn_ack,
    // next state and segment
    output reg  [ 3:0] f_state_nxt,
    output reg  [ 3:0] f_seg_nxt,
    // busy wait, status, failure
    output reg         f_ready,
    output reg         f_status_chk,
    output reg         f_enter_busy,
    output reg         f_fail,
    output reg  [ 7:0] f_fail_code,
    output reg         f_fail_all,
    output reg         f_offline,
    // time-out reset and retry
    output reg         f_recov_set,
    output reg         f_recov_clr,
    output reg         f_retry,
    output reg         f_retry_mp,
    // sequence: first segment, sub-read, planes
    output reg         f_first,
    output reg         f_sub_adv,
    output reg         f_sw_adv,
    output reg         f_sw_done,
    output reg         f_plane_adv,
    output reg         f_mp_adv,
    output reg         f_post_start,
    output reg         f_sel_adv,
    // finish
    output reg         f_finish,
    // release walk: its start, plane one's slot list first, plane two's slot list
    output reg         f_free_start,
    output reg         f_free_one,
    output reg         f_free_two,
    // suspend resolution and aux done
    output reg         f_susp_run_set,
    output reg         f_susp_wd,
    output reg         f_susp_resolved,
    output reg         f_susp_finished,
    output reg         f_aux,
    output reg         f_aux_res,
    output reg  [ 3:0] f_aux_ret,
    // cache-read chain
    output wire        f_rnd,
    output reg         f_rnd_clr,
    output reg         f_close,
    output reg         f_close_clr,
    output reg         f_ch_set,
    output reg         f_ch_clr
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_chseq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // First segment of an operation kind.
  function [3:0] f_first_seg(input [3:0] kind);
    begin
      case (kind)
        OPK_READ:        f_first_seg = SEG_RDCMD;
        OPK_PROGRAM:     f_first_seg = SEG_PROG;
        OPK_ERASE:       f_first_seg = SEG_ERASE;
        OPK_RESET:       f_first_seg = SEG_RESET;
        OPK_READ_ID:     f_first_seg = SEG_READID;
        OPK_READ_STATUS: f_first_seg = SEG_STATUS;
        OPK_GET_FEAT:    f_first_seg = SEG_GETFEAT;
        OPK_SWEEP:       f_first_seg = SEG_RDCMD;
        default:         f_first_seg = SEG_SETFEAT;
      endcase
    end
  endfunction

  wire       w_seg_rdd;  // a data-out segment (page or cache register)
  wire       w_seg_st;  // a segment that ends with status, ID or feature bytes
  wire       w_chain;  // a read of a cache-read chain
  wire       w_ch_hit;  // the die's read-ahead page is this read's
  wire       w_ch_pl;  // this read's row is on the plane of the die's read-ahead row
  wire       w_close;  // the die's chain is left open: close it with 3Fh first
  wire [3:0] w_rd_seg;  // first segment of a read
  wire       w_rd_rnd;  // it is the random form of SEG_CACHE
  wire [3:0] w_first_seg;  // first segment of the operation
  wire       w_st_done;
  wire [7:0] w_st_byte;
  wire       w_leftover;
  wire       w_unsent;  // a program still closing a chain left open: none of its data was sent
  reg        f_plane_end;  // the current plane (or the single plane) ended
  reg        f_crc_stop;  // plane one's CRC mismatch ends a multi-plane program (both planes)

  assign w_seg_st  = (cx_seg == SEG_READID) || (cx_seg == SEG_STATUS) ||
                     (cx_seg == SEG_POLL) || (cx_seg == SEG_FEATDATA) ||
                     (cx_seg == SEG_SUSPEND);
  assign w_seg_rdd = (cx_seg == SEG_RDDATA) || (cx_seg == SEG_RDDATA_C);

  // Cache-read chain: the first segment of a chained read. With the chain open, the read-ahead
  // page is the wanted one (the read-ahead command, or 3Fh for the last read) or is replaced
  // (00h, address, 31h first: a row on the read-ahead row's plane); with it closed, the page is
  // read with 00h-30h (then the read-ahead command, except for the last). An operation outside
  // the chain, or a chained read on the other plane, that finds the chain open closes it first
  // with 3Fh; a reset does not need to (FFh ends the read-ahead).
  assign w_chain = (cx_kind == OPK_READ) && (cx_cache != CACHE_NONE) && !cx_mp && !cx_soft;
  assign w_ch_hit = die_ch_open && (die_ch_row == cx_row);
  assign w_ch_pl = (die_ch_row[ROW_PLANE_BIT] == cx_row[ROW_PLANE_BIT]);
  assign w_close = die_ch_open && (cx_kind != OPK_RESET) && (!w_chain || (!w_ch_hit && !w_ch_pl));
  assign w_rd_seg   = !(w_chain && die_ch_open) ? SEG_RDCMD :
                      (w_ch_hit && (cx_cache == CACHE_LAST)) ? SEG_CACHE_END : SEG_CACHE;
  assign w_rd_rnd = w_chain && die_ch_open && !w_ch_hit && w_ch_pl;
  assign w_first_seg = w_close ? SEG_CACHE_END : (cx_kind == OPK_READ) ? w_rd_seg : f_first_seg(
      cx_kind
  );

  assign w_st_done = (cx_state == CX_ST) && ev_st && ev_st_last;
  assign w_st_byte = ev_st_data;

  // Reserved slots that will not be filled: the rest of a soft read, or the second plane of a
  // multi-plane program whose first plane took the die offline or failed its CRC.
  assign w_leftover = (cx_soft && sl_slots_got) ||
                      ((cx_kind == OPK_PROGRAM) && cx_mp && !cx_plane &&
                       (cx_cnt2 != 4'd0));
  // A program whose 3Fh (the close of a chain left open) times out on every retry never
  // reaches its data-in: the PHY adapter frees none of its staged slots, so the engine does.
  assign w_unsent = (cx_kind == OPK_PROGRAM) && cx_close;


  // ---------------------------------------------------------------- flow: state decisions
  // Events are taken only in the state that expects them (the route FIFOs guarantee that).
  always @* begin
    f_state_nxt     = cx_state;
    f_seg_nxt       = cx_seg;
    f_ready         = 1'b0;
    f_status_chk    = 1'b0;
    f_retry         = 1'b0;
    f_recov_set     = 1'b0;
    f_fail          = 1'b0;
    f_fail_code     = ST_OK;
    f_offline       = 1'b0;
    f_enter_busy    = 1'b0;
    f_sub_adv       = 1'b0;
    f_sw_adv        = 1'b0;
    f_sw_done       = 1'b0;
    f_susp_run_set  = 1'b0;
    f_susp_wd       = 1'b0;
    f_susp_resolved = 1'b0;
    f_susp_finished = 1'b0;
    f_aux           = 1'b0;
    f_aux_res       = 1'b0;
    f_aux_ret       = CX_DONE;
    f_mp_adv        = 1'b0;
    f_post_start    = 1'b0;
    f_sel_adv       = 1'b0;
    f_fail_all      = 1'b0;
    f_crc_stop      = 1'b0;
    f_retry_mp      = 1'b0;
    f_first         = 1'b0;
    f_rnd_clr       = 1'b0;
    f_close         = 1'b0;
    f_close_clr     = 1'b0;
    f_ch_set        = 1'b0;
    f_ch_clr        = 1'b0;
    case (cx_state)
      CX_IDLE: begin
        if (op_ld) begin
          if (die_offline && (op_kind != OPK_RESET)) begin
            f_state_nxt = CX_DONE;
          end else begin
            f_state_nxt = CX_SETUP0;
          end
        end
      end
      CX_SETUP0: f_state_nxt = CX_SETUP1;
      // A sweep waits here for its channel's sweep token (one sweep per channel collects its
      // counts at a time); aborted before its first read, it ends at once; with n = 0 it asks
      // for its (empty) result without a read.
      CX_SETUP1: begin
        if (sw_is && sw_abt) begin
          f_fail      = 1'b1;
          f_fail_code = ST_ABORTED;
        end else if (sw_is && !sw_tok) begin
          f_state_nxt = CX_SETUP1;
        end else if (sw_is && sw_none) begin
          f_first     = 1'b1;
          f_sw_done   = 1'b1;
          f_state_nxt = CX_SWRES;
        end else begin
          f_state_nxt = CX_REQ;
          f_first     = 1'b1;
          f_close     = w_close;
          f_seg_nxt   = w_first_seg;
        end
      end
      CX_REQ: begin
        if (cx_gnt) begin
          f_state_nxt = CX_RUN;
        end
      end
      CX_RUN: begin
        if (cx_seg_end) begin
          f_state_nxt = w_seg_st ? CX_ST : CX_SYNC;
        end
      end
      CX_SYNC: begin
        if (ev_sync) begin
          if (w_seg_rdd) begin
            if (sw_is) begin
              // Read boundary of a sweep: an abort stops it here; otherwise the next read, or
              // after the last one the slot release and the valley result.
              if (sw_abt) begin
                f_fail      = 1'b1;
                f_fail_code = ST_ABORTED;
              end else if (!sw_last) begin
                f_sw_adv    = 1'b1;
                f_state_nxt = CX_REQ;
                f_seg_nxt   = SEG_RDCMD;
              end else begin
                f_sw_done = 1'b1;
              end
            end else if (cx_soft && (cx_sub != 2'd2)) begin
              f_sub_adv   = 1'b1;
              f_state_nxt = CX_REQ;
              f_seg_nxt   = SEG_RDCMD;
            end else if (cx_pcs) begin
              f_sel_adv   = 1'b1;
              f_state_nxt = CX_REQ;
              f_seg_nxt   = SEG_RDDATA;
            end
          end else if (cx_seg == SEG_RESUME) begin
            f_aux     = 1'b1;
            f_aux_res = 1'b1;
            f_aux_ret = CX_BUSY;
          end else begin
            f_enter_busy = 1'b1;
            f_state_nxt  = CX_BUSY;
          end
        end
      end
      CX_BUSY: begin
        if (bt_timeout && cx_recov) begin
          f_fail      = 1'b1;
          f_fail_code = ST_TIMEOUT;
          f_fail_all  = cx_mpc;
          f_offline   = 1'b1;
        end else if (bt_timeout) begin
          f_recov_set = 1'b1;
          f_state_nxt = CX_REQ;
          f_seg_nxt   = SEG_RESET;
        end else if (sp_ready && sp_hold && !data_busy) begin
          // Not while a codeword transfer is granted: the suspend command would reach the bus
          // that transfer's time after the read-waiting flag was looked at (the busy wait goes
          // on meanwhile). Only with the hold in force since the cycle before: no data segment
          // is granted at the end of this cycle or the next, and from then on the suspend's
          // high-class request goes first.
          if (rd_wait || sp_sent) begin
            // A read waits, or this suspend op's command already went to the bus once (an
            // erase retried after a time-out): the operation's one suspend is spent.
            f_susp_run_set = 1'b1;
            f_state_nxt    = CX_REQ;
            f_seg_nxt      = SEG_SUSPEND;
          end else begin
            // No read waits for the die any more: withdrawn, no command sent. The suspend op's
            // done (ABORTED) goes out and the engine returns to this busy wait.
            f_susp_wd = 1'b1;
            f_aux     = 1'b1;
            f_aux_res = 1'b0;
            f_aux_ret = CX_BUSY;
          end
        end else if (bt_rb_ready) begin
          f_ready = 1'b1;
        end else if (cfg_poll_mode && bt_poll_due) begin
          f_state_nxt = CX_REQ;
          f_seg_nxt   = SEG_POLL;
        end
      end
      CX_ST: begin
        if (w_st_done) begin
          case (cx_seg)
            SEG_POLL: begin
              if (cx_post) begin
                f_status_chk = 1'b1;
                if (!cx_sel) begin
                  f_sel_adv   = 1'b1;
                  f_state_nxt = CX_REQ;
                  f_seg_nxt   = SEG_POLL;
                end
              end else if (w_st_byte[NSTAT_RDY]) begin
                f_ready = 1'b1;
              end else begin
                f_enter_busy = 1'b1;
                f_state_nxt  = CX_BUSY;
              end
            end
            SEG_STATUS, SEG_SUSPEND: begin
              if (cx_kind == OPK_READ_STATUS) begin
                f_state_nxt = CX_DONE;
              end else if (sp_run) begin
                if (w_st_byte[cfg_stat_susp_bit]) begin
                  f_susp_resolved = 1'b1;
                  f_aux           = 1'b1;
                  f_aux_ret       = CX_SUSP;
                end else if (w_st_byte[NSTAT_RDY]) begin
                  f_susp_finished = 1'b1;
                  if (cx_mpc) begin
                    f_post_start = 1'b1;
                    f_state_nxt  = CX_REQ;
                    f_seg_nxt    = SEG_POLL;
                  end else begin
                    f_status_chk = 1'b1;
                  end
                end else if (bt_timeout) begin
                  // Neither suspended nor ready within the operation's busy limit: the
                  // time-out path, as from the busy wait (the suspend is tried again on a
                  // retry).
                  f_recov_set = 1'b1;
                  f_state_nxt = CX_REQ;
                  f_seg_nxt   = SEG_RESET;
                end else begin
                  f_state_nxt = CX_REQ;
                  f_seg_nxt   = SEG_STATUS;
                end
              end else begin
                f_status_chk = 1'b1;
              end
            end
            default: begin
              f_state_nxt = CX_DONE;
            end
          endcase
        end
      end
      // A first read refused its slots gives its die back while a re-read of the die waits:
      // the operation ends without data-out (both planes of a multi-plane read), reported as
      // ST_REQUEUE; the scheduler requeues it and it repeats its array read.
      CX_ALLOC: begin
        if (al_acc) begin
          f_state_nxt = CX_GNT;
        end else if (rq_go) begin
          f_fail      = 1'b1;
          f_fail_code = ST_REQUEUE;
          f_fail_all  = cx_tmp;
        end
      end
      CX_GNT: begin
        if (sl_gnt_last) begin
          f_state_nxt = CX_REQ;
        end
      end
      CX_FREE: begin
        if (sl_fr_last) begin
          f_state_nxt = sp_pend ? CX_DONE_AUX : (sw_done ? CX_SWRES : CX_DONE);
        end
      end
      CX_SWRES: begin
        if (sw_res_valid) begin
          f_state_nxt = CX_DONE;
        end
      end
      // Back to the busy wait after a resume: a new busy wait (guard and poll interval
      // reloaded); after a withdrawn suspend: the same busy wait, no command having been sent.
      CX_DONE_AUX: begin
        if (dn_ack) begin
          f_state_nxt  = sp_aux_ret;
          f_enter_busy = (sp_aux_ret == CX_BUSY) && !sp_wd;
        end
      end
      CX_DONE: begin
        if (dn_ack) begin
          f_state_nxt = CX_IDLE;
        end
      end
      CX_SUSP: begin
        if (resume_go) begin
          if (sp_lost) begin
            f_fail      = 1'b1;
            f_fail_code = ST_TIMEOUT;
            f_aux       = 1'b1;
            f_aux_res   = 1'b1;
            f_aux_ret   = CX_DONE;
          end else begin
            f_state_nxt = CX_REQ;
            f_seg_nxt   = SEG_RESUME;
          end
        end
      end
      default:   f_state_nxt = CX_IDLE;
    endcase
    // Ready after a time-out reset: a program ends with TIMEOUT, others retry or go offline.
    // The reset drops a plane-one page the die held: both planes fail, or retry from plane one.
    // A time-out in the close of a chain comes before the operation started: it is retried.
    if (f_ready && cx_recov) begin
      if ((cx_kind == OPK_PROGRAM) && !cx_close) begin
        f_fail      = 1'b1;
        f_fail_code = ST_TIMEOUT;
        f_fail_all  = cx_mpc;
      end else if (cx_retry < cfg_retry_max) begin
        f_retry     = 1'b1;
        f_retry_mp  = cx_tmp && cx_plane;
        f_state_nxt = (cx_tmp && cx_plane) ? CX_SETUP0 : CX_REQ;
        f_first     = 1'b1;
        f_close     = w_close;
        f_seg_nxt   = w_first_seg;
      end else begin
        f_fail      = 1'b1;
        f_fail_code = ST_TIMEOUT;
        f_fail_all  = cx_mpc;
        f_offline   = 1'b1;
      end
    end else if (f_ready) begin
      case (cx_bseg)
        SEG_RDCMD: begin
          if (cx_tmp && !cx_plane) begin
            f_mp_adv = 1'b1;
          end else if (w_chain && (cx_cache != CACHE_LAST)) begin
            f_state_nxt = CX_REQ;
            f_seg_nxt   = SEG_CACHE;
          end else begin
            f_post_start = cx_mpc;
            f_state_nxt  = ((cx_soft || sw_is) && sl_slots_got) ? CX_REQ : CX_ALLOC;
            f_seg_nxt    = SEG_RDDATA;
          end
        end
        SEG_PROG, SEG_ERASE: begin
          if ((cx_bseg == SEG_PROG) && cx_crc_bad) begin
            // A mismatch in either plane of a multi-plane program fails both commands: plane
            // two's FFh also dropped plane one's page (in the die since 11h), and after plane
            // one's FFh plane two is not sent (its slots are released at the finish).
            f_fail      = 1'b1;
            f_fail_code = ST_INT_DATA_ERR;
            f_fail_all  = cx_mpc || (cx_tmp && !cx_plane);
            f_crc_stop  = cx_tmp && !cx_plane;
          end else if (cx_tmp && !cx_plane) begin
            f_mp_adv = 1'b1;
          end else if (cx_mpc) begin
            f_post_start = 1'b1;
            f_state_nxt  = CX_REQ;
            f_seg_nxt    = SEG_POLL;
          end else if (cfg_poll_mode) begin
            f_status_chk = 1'b1;
          end else begin
            f_state_nxt = CX_REQ;
            f_seg_nxt   = SEG_STATUS;
          end
        end
        SEG_GETFEAT: begin
          f_state_nxt = CX_REQ;
          f_seg_nxt   = SEG_FEATDATA;
        end
        SEG_CACHE, SEG_CACHE_END: begin
          if (cx_close) begin
            // The chain left open is closed: the operation's own sequence starts.
            f_close_clr = 1'b1;
            f_ch_clr    = 1'b1;
            f_state_nxt = CX_REQ;
            f_seg_nxt   = f_first_seg(cx_kind);
          end else if (cx_rnd) begin
            f_rnd_clr   = 1'b1;
            f_state_nxt = CX_REQ;
            f_seg_nxt   = (cx_cache == CACHE_LAST) ? SEG_CACHE_END : SEG_CACHE;
          end else begin
            f_ch_set    = (cx_bseg == SEG_CACHE);
            f_ch_clr    = (cx_bseg == SEG_CACHE_END);
            f_state_nxt = CX_ALLOC;
            f_seg_nxt   = SEG_RDDATA_C;
          end
        end
        default: begin
          f_state_nxt = CX_DONE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- flow: plane and finish
  // A status check, an INT_DATA_ERR, a program time-out, a finished read plane or a first plane
  // taken by the die end the plane; the second plane of a multi-plane operation follows unless
  // the die went offline or plane one's data failed its CRC (both planes fail; plane two's
  // slots, never sent, are released). Plane one's per-plane status read or data-out does not
  // end a plane.
  always @* begin
    f_plane_end  = 1'b0;
    f_plane_adv  = 1'b0;
    f_finish     = 1'b0;
    f_free_one   = 1'b0;
    f_free_two   = 1'b0;
    f_free_start = 1'b0;
    f_recov_clr  = f_ready && cx_recov;
    if ((f_status_chk && !cx_pcs) || (f_fail && !f_offline && !f_aux) || f_mp_adv ||
        ((cx_state == CX_SYNC) && ev_sync && w_seg_rdd && !(sw_is && !sw_last && !sw_abt) &&
         !(cx_soft && (cx_sub != 2'd2)) && !cx_pcs)) begin
      f_plane_end = 1'b1;
    end
    if (f_plane_end && cx_mp && !cx_plane && !f_crc_stop) begin
      f_plane_adv = 1'b1;
    end else if (f_plane_end || f_offline) begin
      f_finish = 1'b1;
    end
    // Release walk: plane two's never-sent slots when the die goes offline or plane one fails
    // its CRC, and plane one's too when the program never started (its chain close took the
    // die offline), since then the PHY adapter frees none of them.
    // A sweep's one slot goes back at its end, whatever the end (the last read, an abort, a
    // time-out), once it was reserved.
    f_free_one   = f_finish && ((f_offline && w_unsent) || (sw_is && sl_slots_got));
    f_free_two   = f_finish && (f_offline || f_crc_stop) && w_leftover;
    f_free_start = f_free_one || f_free_two;
  end
  assign f_rnd = w_rd_rnd;

endmodule
