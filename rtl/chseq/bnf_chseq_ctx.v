// bnf_chseq_ctx: one operation engine of the channel sequencer (two per die).
//
// Function: holds one die operation and walks its sequence of segments (specification:
//   "Channel sequencer"): requests the bus for a segment (cx_req, class cx_req_hi), waits for
//   the segment's SYNC or status bytes, watches ready/busy or polls status, supervises the busy
//   time, resets the die and retries after a time-out, reserves slots before a data-out, and
//   reports its done. It also resolves a suspend (holding the operation in CX_SUSP) and runs
//   the resume, runs the two planes of a multi-plane operation (first plane in the multi-plane
//   form, then per-plane status reads or data-outs) and the reads of a cache-read chain.
// Handshakes: op_ld only while idle; al_req/al_n held until al_acc; fr_req/fr_slot held until
//   fr_ack; dn_req and the dn_* fields held until dn_ack; cx_req held until cx_gnt.
// Latency: op_ld to the first bus request: 3 cycles (two column shift-and-add steps).
// Parts: busy supervision (bnf_chseq_ctx_busy), slot list (bnf_chseq_ctx_slot), suspend
//   bookkeeping (bnf_chseq_ctx_susp), result and report fields (bnf_chseq_ctx_rpt); the flow
//   decisions, the state and the operation registers are here.
// Timing: outputs are registers or small muxes of registers; the busy time-out compare is 16
//   bits against a 4:1 selected limit; the chain hit is a 20-bit compare of two registers.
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
    input  wire [                   15:0] cfg_poll_interval,
    input  wire [                   15:0] cfg_to_read,
    input  wire [                   15:0] cfg_to_prog,
    input  wire [                   15:0] cfg_to_erase,
    input  wire [                   15:0] cfg_to_other,
    input  wire [                    3:0] cfg_retry_max,
    input  wire [                    2:0] cfg_stat_susp_bit,
    input  wire [                   11:0] cfg_soft_set,
    input  wire [                    7:0] cfg_feat_read_offset,
    // time base and ready/busy of this die
    input  wire                           tick,
    input  wire                           rb_n,
    // bus request and the segment's fields
    output wire                           cx_req,
    output wire                           cx_req_hi,
    input  wire                           cx_gnt,
    input  wire                           cx_seg_end,
    output wire [                    3:0] cx_seg,
    output wire                           cx_ofs,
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
    output wire [          NUM_CODES-1:0] cx_code_busy
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_chseq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);

  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 4)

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
        default:         f_first_seg = SEG_SETFEAT;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------- control registers
  reg  [         3:0] cx_state_q;
  reg  [         3:0] cx_seg_q;
  reg  [         3:0] cx_bseg_q;  // busy-making segment being waited for
  reg  [         3:0] cx_kind_q;
  reg                 cx_mp_q;
  reg                 cx_soft_q;
  reg  [         1:0] cx_cache_q;
  reg                 cx_rnd_q;  // the next SEG_CACHE is the random form (00h, address, 31h)
  reg                 cx_plane_q;
  reg  [         1:0] cx_sub_q;  // sub-read of a soft read
  reg                 cx_recov_q;  // busy wait of a time-out reset
  reg  [         3:0] cx_retry_q;
  reg                 cx_mpc_q;  // plane one of a multi-plane operation is held in the die
  reg                 cx_post_q;  // both planes started: per-plane status reads or data-outs
  reg                 cx_sel_q;  // plane of the per-plane status read or data-out
  reg  [         3:0] cx_crc_cnt_q;
  reg                 cx_crc_bad_q;

  // ---------------------------------------------------------------- datapath registers
  reg  [   TAG_W-1:0] cx_tag_q;
  reg  [   TAG_W-1:0] cx_tag2_q;
  reg  [        19:0] cx_row_q;
  reg  [        19:0] cx_row2_q;
  reg  [         2:0] cx_cws_q;
  reg  [         2:0] cx_cws2_q;
  reg  [         3:0] cx_cnt_q;
  reg  [         3:0] cx_cnt2_q;
  reg  [         1:0] cx_code_q;
  reg  [         3:0] cx_oset_q;
  reg  [  SLOT_W-1:0] cx_rctx_q;
  reg                 cx_rctx_vld_q;
  reg  [         7:0] cx_faddr_q;
  reg  [        31:0] cx_fdata_q;
  reg  [        15:0] cx_col_q;
  reg  [        15:0] cx_col1_q;  // plane one's column, for its data-out after plane two
  reg  [        15:0] cx_col_part_q;

  // ---------------------------------------------------------------- derived values
  wire [        19:0] w_row;
  wire [   TAG_W-1:0] w_tag;
  wire [         2:0] w_cws;
  wire [         3:0] w_cnt;
  wire [        15:0] w_cwb;
  wire [         3:0] w_want_raw;
  wire [         3:0] w_want;
  wire                w_need_ofs;
  wire                w_pe;
  wire                w_seg_rdd;  // a data-out segment (page or cache register)
  wire                w_chain;  // a read of a cache-read chain
  wire                w_ch_hit;  // the die's read-ahead page is this read's
  wire [         3:0] w_rd_seg;  // first segment of a read
  wire                w_rd_rnd;  // it is the random form of SEG_CACHE
  wire                w_tmp;  // a multi-plane program, erase or read (not a soft read)
  wire                w_psel;  // plane whose fields the segment uses
  wire                w_pcs;  // the per-plane status read or data-out of plane one is next
  wire                w_seg_hi;
  wire                w_seg_busy;
  wire                w_seg_st;
  wire                w_st_done;
  wire [         7:0] w_st_byte;
  wire                w_leftover;

  // ---------------------------------------------------------------- flow decisions
  reg  [         3:0] f_state_nxt;
  reg  [         3:0] f_seg_nxt;
  reg                 f_ready;  // the busy wait ended with the die ready
  reg                 f_status_chk;  // check the fail bit of w_st_byte
  reg                 f_plane_end;  // the current plane (or the single plane) ended
  reg                 f_finish;  // the operation ended: free leftovers, dones
  reg                 f_retry;  // restart after a successful time-out reset
  reg                 f_recov_set;
  reg                 f_recov_clr;
  reg                 f_fail;  // record f_fail_code
  reg  [         7:0] f_fail_code;
  reg                 f_offline;  // the die goes offline
  reg                 f_enter_busy;
  reg                 f_sub_adv;
  reg                 f_plane_adv;
  reg                 f_susp_run_set;
  reg                 f_susp_resolved;  // suspend op resolved as suspended
  reg                 f_susp_finished;  // suspend op resolved as already finished
  reg                 f_aux;  // go to CX_DONE_AUX
  reg                 f_aux_res;
  reg  [         3:0] f_aux_ret;
  reg                 f_free_start;
  reg                 f_mp_adv;  // plane one of a multi-plane operation taken by the die
  reg                 f_post_start;  // start the per-plane status reads or data-outs
  reg                 f_sel_adv;  // on to plane two's status read or data-out
  reg                 f_fail_all;  // the failure hits both planes (plane one was dropped)
  reg                 f_retry_mp;  // a retry starts again from plane one
  reg                 f_first;  // the operation's first segment is chosen (load or retry)
  reg                 f_rnd_clr;
  reg                 f_ch_set;  // this read's 31h started the read-ahead of the next row
  reg                 f_ch_clr;  // its 3Fh ended the chain

  // ---------------------------------------------------------------- busy, slot, suspend parts
  wire                w_ld;  // operation load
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
  wire                sp_fin;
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
  assign w_tmp  = cx_mp_q && !cx_soft_q &&
                  ((cx_kind_q == OPK_READ) || (cx_kind_q == OPK_PROGRAM) ||
                   (cx_kind_q == OPK_ERASE));
  assign w_psel = cx_post_q ? cx_sel_q : cx_plane_q;
  assign w_pcs = cx_post_q && !cx_sel_q;
  assign w_row = w_psel ? cx_row2_q : cx_row_q;
  assign w_tag = w_psel ? cx_tag2_q : cx_tag_q;
  assign w_cws = w_psel ? cx_cws2_q : cx_cws_q;
  assign w_cnt = w_psel ? cx_cnt2_q : cx_cnt_q;
  assign w_cwb = code_cwb[cx_code_q*16+:16];

  // Wanted read offset set; any index of 8 or more is the power-on default.
  assign w_want_raw = cx_soft_q ? cfg_soft_set[cx_sub_q*4+:4] : cx_oset_q;
  assign w_want = w_want_raw[3] ? OSET_DEFAULT : w_want_raw;
  assign w_need_ofs = !die_ofs_known || (die_ofs != w_want);

  assign w_pe = (cx_kind_q == OPK_PROGRAM) || (cx_kind_q == OPK_ERASE);

  assign w_seg_hi   = (cx_seg_q == SEG_RDCMD) || (cx_seg_q == SEG_SUSPEND) ||
                      (cx_seg_q == SEG_RESUME) || (cx_seg_q == SEG_CACHE) ||
                      (cx_seg_q == SEG_CACHE_END);
  assign w_seg_st   = (cx_seg_q == SEG_READID) || (cx_seg_q == SEG_STATUS) ||
                      (cx_seg_q == SEG_POLL) || (cx_seg_q == SEG_FEATDATA) ||
                      (cx_seg_q == SEG_SUSPEND);
  assign w_seg_busy = (cx_seg_q == SEG_RDCMD) || (cx_seg_q == SEG_PROG) ||
                      (cx_seg_q == SEG_ERASE) || (cx_seg_q == SEG_RESET) ||
                      (cx_seg_q == SEG_GETFEAT) || (cx_seg_q == SEG_SETFEAT) ||
                      (cx_seg_q == SEG_CACHE) || (cx_seg_q == SEG_CACHE_END);
  assign w_seg_rdd = (cx_seg_q == SEG_RDDATA) || (cx_seg_q == SEG_RDDATA_C);

  // Cache-read chain: the first segment of a chained read. With the chain open, the read-ahead
  // page is the wanted one (31h, or 3Fh for the last read) or is replaced (00h, address, 31h
  // first); with it closed, the page is read with 00h-30h (then 31h, except for the last).
  assign w_chain = (cx_kind_q == OPK_READ) && (cx_cache_q != CACHE_NONE) && !cx_mp_q && !cx_soft_q;
  assign w_ch_hit = die_ch_open && (die_ch_row == cx_row_q);
  assign w_rd_seg   = !(w_chain && die_ch_open) ? SEG_RDCMD :
                      (w_ch_hit && (cx_cache_q == CACHE_LAST)) ? SEG_CACHE_END : SEG_CACHE;
  assign w_rd_rnd = w_chain && die_ch_open && !w_ch_hit;

  assign w_st_done = (cx_state_q == CX_ST) && ev_st && ev_st_last;
  assign w_st_byte = ev_st_data;

  // Reserved slots that will not be filled: the rest of a soft read, or the second plane of a
  // multi-plane program whose first plane took the die offline.
  assign w_leftover = (cx_soft_q && sl_slots_got) ||
                      ((cx_kind_q == OPK_PROGRAM) && cx_mp_q && !cx_plane_q &&
                       (cx_cnt2_q != 4'd0));


  // ---------------------------------------------------------------- flow: state decisions
  // Events are taken only in the state that expects them (the route FIFOs guarantee that).
  always @* begin
    f_state_nxt     = cx_state_q;
    f_seg_nxt       = cx_seg_q;
    f_ready         = 1'b0;
    f_status_chk    = 1'b0;
    f_retry         = 1'b0;
    f_recov_set     = 1'b0;
    f_fail          = 1'b0;
    f_fail_code     = ST_OK;
    f_offline       = 1'b0;
    f_enter_busy    = 1'b0;
    f_sub_adv       = 1'b0;
    f_susp_run_set  = 1'b0;
    f_susp_resolved = 1'b0;
    f_susp_finished = 1'b0;
    f_aux           = 1'b0;
    f_aux_res       = 1'b0;
    f_aux_ret       = CX_DONE;
    f_mp_adv        = 1'b0;
    f_post_start    = 1'b0;
    f_sel_adv       = 1'b0;
    f_fail_all      = 1'b0;
    f_retry_mp      = 1'b0;
    f_first         = 1'b0;
    f_rnd_clr       = 1'b0;
    f_ch_set        = 1'b0;
    f_ch_clr        = 1'b0;
    case (cx_state_q)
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
      CX_SETUP1: begin
        f_state_nxt = CX_REQ;
        f_first     = 1'b1;
        f_seg_nxt   = (cx_kind_q == OPK_READ) ? w_rd_seg : f_first_seg(cx_kind_q);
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
            if (cx_soft_q && (cx_sub_q != 2'd2)) begin
              f_sub_adv   = 1'b1;
              f_state_nxt = CX_REQ;
              f_seg_nxt   = SEG_RDCMD;
            end else if (w_pcs) begin
              f_sel_adv   = 1'b1;
              f_state_nxt = CX_REQ;
              f_seg_nxt   = SEG_RDDATA;
            end
          end else if (cx_seg_q == SEG_RESUME) begin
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
        if (bt_timeout && cx_recov_q) begin
          f_fail      = 1'b1;
          f_fail_code = ST_TIMEOUT;
          f_fail_all  = cx_mpc_q;
          f_offline   = 1'b1;
        end else if (bt_timeout) begin
          f_recov_set = 1'b1;
          f_state_nxt = CX_REQ;
          f_seg_nxt   = SEG_RESET;
        end else if (sp_pend && !sp_run && !cx_recov_q && w_pe && !(w_tmp && !cx_plane_q)) begin
          f_susp_run_set = 1'b1;
          f_state_nxt    = CX_REQ;
          f_seg_nxt      = SEG_SUSPEND;
        end else if (bt_rb_ready) begin
          f_ready = 1'b1;
        end else if (cfg_poll_mode && bt_poll_due) begin
          f_state_nxt = CX_REQ;
          f_seg_nxt   = SEG_POLL;
        end
      end
      CX_ST: begin
        if (w_st_done) begin
          case (cx_seg_q)
            SEG_POLL: begin
              if (cx_post_q) begin
                f_status_chk = 1'b1;
                if (!cx_sel_q) begin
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
              if (cx_kind_q == OPK_READ_STATUS) begin
                f_state_nxt = CX_DONE;
              end else if (sp_run) begin
                if (w_st_byte[cfg_stat_susp_bit]) begin
                  f_susp_resolved = 1'b1;
                  f_aux           = 1'b1;
                  f_aux_ret       = CX_SUSP;
                end else if (w_st_byte[NSTAT_RDY]) begin
                  f_susp_finished = 1'b1;
                  if (cx_mpc_q) begin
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
      CX_ALLOC: begin
        if (al_acc) begin
          f_state_nxt = CX_GNT;
        end
      end
      CX_GNT: begin
        if (sl_gnt_last) begin
          f_state_nxt = CX_REQ;
        end
      end
      CX_FREE: begin
        if (sl_fr_last) begin
          f_state_nxt = sp_pend ? CX_DONE_AUX : CX_DONE;
        end
      end
      CX_DONE_AUX: begin
        if (dn_ack) begin
          f_state_nxt  = sp_aux_ret;
          f_enter_busy = (sp_aux_ret == CX_BUSY);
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
    if (f_ready && cx_recov_q) begin
      if (cx_kind_q == OPK_PROGRAM) begin
        f_fail      = 1'b1;
        f_fail_code = ST_TIMEOUT;
        f_fail_all  = cx_mpc_q;
      end else if (cx_retry_q < cfg_retry_max) begin
        f_retry     = 1'b1;
        f_retry_mp  = w_tmp && cx_plane_q;
        f_state_nxt = (w_tmp && cx_plane_q) ? CX_SETUP0 : CX_REQ;
        f_first     = 1'b1;
        f_seg_nxt   = (cx_kind_q == OPK_READ) ? w_rd_seg : f_first_seg(cx_kind_q);
      end else begin
        f_fail      = 1'b1;
        f_fail_code = ST_TIMEOUT;
        f_fail_all  = cx_mpc_q;
        f_offline   = 1'b1;
      end
    end else if (f_ready) begin
      case (cx_bseg_q)
        SEG_RDCMD: begin
          if (w_tmp && !cx_plane_q) begin
            f_mp_adv = 1'b1;
          end else if (w_chain && (cx_cache_q != CACHE_LAST)) begin
            f_state_nxt = CX_REQ;
            f_seg_nxt   = SEG_CACHE;
          end else begin
            f_post_start = cx_mpc_q;
            f_state_nxt  = (cx_soft_q && sl_slots_got) ? CX_REQ : CX_ALLOC;
            f_seg_nxt    = SEG_RDDATA;
          end
        end
        SEG_PROG, SEG_ERASE: begin
          if ((cx_bseg_q == SEG_PROG) && cx_crc_bad_q) begin
            f_fail      = 1'b1;
            f_fail_code = ST_INT_DATA_ERR;
            f_fail_all  = cx_mpc_q;
          end else if (w_tmp && !cx_plane_q) begin
            f_mp_adv = 1'b1;
          end else if (cx_mpc_q) begin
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
          if (cx_rnd_q) begin
            f_rnd_clr   = 1'b1;
            f_state_nxt = CX_REQ;
            f_seg_nxt   = (cx_cache_q == CACHE_LAST) ? SEG_CACHE_END : SEG_CACHE;
          end else begin
            f_ch_set    = (cx_bseg_q == SEG_CACHE);
            f_ch_clr    = (cx_bseg_q == SEG_CACHE_END);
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
  // the die went offline. Plane one's per-plane status read or data-out does not end a plane.
  always @* begin
    f_plane_end  = 1'b0;
    f_plane_adv  = 1'b0;
    f_finish     = 1'b0;
    f_free_start = 1'b0;
    f_recov_clr  = f_ready && cx_recov_q;
    if ((f_status_chk && !w_pcs) || (f_fail && !f_offline && !f_aux) || f_mp_adv ||
        ((cx_state_q == CX_SYNC) && ev_sync && w_seg_rdd &&
         !(cx_soft_q && (cx_sub_q != 2'd2)) && !w_pcs)) begin
      f_plane_end = 1'b1;
    end
    if (f_plane_end && cx_mp_q && !cx_plane_q) begin
      f_plane_adv = 1'b1;
    end else if (f_plane_end || f_offline) begin
      f_finish = 1'b1;
    end
    f_free_start = f_finish && f_offline && w_leftover;
  end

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

  // ---------------------------------------------------------------- operation registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_kind_q <= OPK_RESET;
      cx_mp_q <= 1'b0;
      cx_soft_q <= 1'b0;
      cx_cache_q <= CACHE_NONE;
    end else if (w_ld) begin
      cx_kind_q <= op_kind;
      cx_mp_q <= op_mp;
      cx_soft_q <= (op_kind == OPK_READ) && (op_nreads == 2'd3);
      cx_cache_q <= op_cache;
    end
  end

  always @(posedge clk) begin
    if (w_ld) begin
      cx_tag_q      <= op_tag;
      cx_tag2_q     <= op_tag2;
      cx_row_q      <= op_row;
      cx_row2_q     <= op_row2;
      cx_cws_q      <= op_cw_start;
      cx_cws2_q     <= op_cw_start2;
      cx_cnt_q      <= op_cw_cnt;
      cx_cnt2_q     <= op_cw_cnt2;
      cx_code_q     <= op_code;
      cx_oset_q     <= op_oset;
      cx_rctx_q     <= op_rctx;
      cx_rctx_vld_q <= op_rctx_vld;
      cx_faddr_q    <= op_faddr;
      cx_fdata_q    <= op_fdata;
    end
  end

  // Column address of the plane's first codeword: cw_start * CW_BYTES by shift-and-add.
  always @(posedge clk) begin
    if (cx_state_q == CX_SETUP0) begin
      cx_col_part_q <= (w_cws[0] ? w_cwb : 16'h0) + (w_cws[1] ? {w_cwb[14:0], 1'b0} : 16'h0);
    end
    if (cx_state_q == CX_SETUP1) begin
      cx_col_q <= cx_col_part_q + (w_cws[2] ? {w_cwb[13:0], 2'b00} : 16'h0);
    end
    if (f_plane_adv) begin
      cx_col1_q <= cx_col_q;
    end
  end

  // ---------------------------------------------------------------- plane, sub-read, retries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_plane_q <= 1'b0;
      cx_sub_q   <= 2'd0;
      cx_retry_q <= 4'd0;
      cx_recov_q <= 1'b0;
    end else if (w_ld) begin
      cx_plane_q <= 1'b0;
      cx_sub_q   <= 2'd0;
      cx_retry_q <= 4'd0;
      cx_recov_q <= 1'b0;
    end else begin
      if (f_plane_adv) begin
        cx_plane_q <= 1'b1;
      end else if (f_retry_mp) begin
        cx_plane_q <= 1'b0;
      end
      if (f_sub_adv) begin
        cx_sub_q <= cx_sub_q + 2'd1;
      end
      if (f_retry) begin
        cx_retry_q <= cx_retry_q + 4'd1;
      end
      if (f_recov_set) begin
        cx_recov_q <= 1'b1;
      end else if (f_recov_clr) begin
        cx_recov_q <= 1'b0;
      end
    end
  end

  // Random form of the chained read's first SEG_CACHE: chosen with the first segment.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_rnd_q <= 1'b0;
    end else if (w_ld || f_rnd_clr) begin
      cx_rnd_q <= 1'b0;
    end else if (f_first) begin
      cx_rnd_q <= (cx_kind_q == OPK_READ) && w_rd_rnd;
    end
  end

  // Multi-plane phases: plane one held in the die (a reset drops it), then the per-plane part.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_mpc_q  <= 1'b0;
      cx_post_q <= 1'b0;
      cx_sel_q  <= 1'b0;
    end else if (w_ld) begin
      cx_mpc_q  <= 1'b0;
      cx_post_q <= 1'b0;
      cx_sel_q  <= 1'b0;
    end else begin
      // Kept through a time-out reset: the failure then covers both planes (or the retry
      // starts again from plane one and clears it).
      if (f_mp_adv) begin
        cx_mpc_q <= 1'b1;
      end else if (f_retry_mp) begin
        cx_mpc_q <= 1'b0;
      end
      if (f_post_start) begin
        cx_post_q <= 1'b1;
        cx_sel_q  <= 1'b0;
      end else if (f_sel_adv) begin
        cx_sel_q <= 1'b1;
      end
    end
  end

  // Busy-making segment being waited for (a resume keeps the program's or erase's).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_bseg_q <= SEG_RESET;
    end else if ((cx_state_q == CX_RUN) && cx_seg_end && w_seg_busy) begin
      cx_bseg_q <= cx_seg_q;
    end
  end

  // ---------------------------------------------------------------- CRC verdicts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_crc_cnt_q <= 4'd0;
      cx_crc_bad_q <= 1'b0;
    end else if (w_ld || f_plane_adv) begin
      cx_crc_cnt_q <= 4'd0;
      cx_crc_bad_q <= 1'b0;
    end else if (ev_crc) begin
      cx_crc_cnt_q <= cx_crc_cnt_q + 4'd1;
      cx_crc_bad_q <= cx_crc_bad_q || !ev_crc_ok;
    end
  end

  // ---------------------------------------------------------------- busy supervision
  bnf_chseq_ctx_busy u_busy (
      .clk              (clk),
      .rst_n            (rst_n),
      .bt_restart       ((cx_state_q == CX_RUN) && cx_seg_end && w_seg_busy),
      .bt_start         (f_enter_busy && (cx_state_q == CX_SYNC)),
      .bt_stop          (f_ready || f_recov_set || f_offline || f_fail || f_finish),
      .bt_enter         (f_enter_busy),
      .bt_in_busy       (cx_state_q == CX_BUSY),
      .bt_hold          (cx_state_q == CX_SUSP),
      .bt_recov         (cx_recov_q),
      .bt_kind          (cx_kind_q),
      .tick             (tick),
      .rb_n             (rb_n),
      .cfg_poll_mode    (cfg_poll_mode),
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
      .sp_lost_set   ((cx_state_q == CX_SUSP) && die_reset_other),
      .sp_aux        (f_aux),
      .sp_aux_res_nxt(f_aux_res),
      .sp_aux_ret_nxt(f_aux_ret),
      .sp_tag_ld     (susp_ld || (resume_go && (cx_state_q == CX_SUSP))),
      .aux_tag       (aux_tag),
      .sp_pend       (sp_pend),
      .sp_run        (sp_run),
      .sp_fin        (sp_fin),
      .sp_lost       (sp_lost),
      .sp_aux_res    (sp_aux_res),
      .sp_aux_ret    (sp_aux_ret),
      .sp_aux_tag    (sp_aux_tag)
  );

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
  // Multi-plane form: plane one's segment (32h, 11h, D1h) or a per-plane data-out (06h-E0h).
  assign cx_mpf = (w_tmp && (cx_post_q || !cx_plane_q)) || cx_rnd_q;
  assign cx_ofs_idx = w_want;
  assign cx_row = w_row;
  assign cx_col = w_pcs ? cx_col1_q : cx_col_q;
  assign cx_cw_first = w_cws;
  assign cx_cw_n = cx_soft_q ? 4'd1 : w_cnt;
  assign cx_slot_base = cx_soft_q ? {1'b0, cx_sub_q} :
                        ((cx_post_q && cx_sel_q) ? cx_cnt_q[2:0] : 3'd0);
  assign cx_slots = sl_slots;
  assign cx_tag = w_tag;
  assign cx_code = cx_code_q;
  assign cx_rctx = cx_rctx_q;
  assign cx_rctx_vld = cx_rctx_vld_q;
  assign cx_nwords = {1'b0, w_cwb[15:1]};
  assign cx_faddr = cx_faddr_q;
  assign cx_fdata = cx_fdata_q;

  assign cx_crc_cnt = cx_crc_cnt_q;
  assign cx_crc_bad = cx_crc_bad_q;

  assign upd_ofs = (cx_state_q == CX_REQ) && cx_gnt && (cx_seg_q == SEG_RDCMD) && w_need_ofs;
  assign upd_ofs_val = w_want;
  // A die reset (FFh of a reset segment or of a program with a CRC mismatch) or a write of the
  // read offset feature makes the die's offset set unknown.
  assign upd_reset       = (cx_state_q == CX_RUN) && cx_seg_end &&
                           ((cx_seg_q == SEG_RESET) || ((cx_seg_q == SEG_PROG) && cx_crc_bad_q));
  assign upd_unknown     = upd_reset || ((cx_state_q == CX_RUN) && cx_seg_end &&
                           (cx_seg_q == SEG_SETFEAT) && (cx_faddr_q == cfg_feat_read_offset));
  assign upd_offline_set = f_offline;
  assign upd_ch_set = f_ch_set;
  assign upd_ch_row = cx_row_q + 20'd1;
  // Any operation outside a chain closes it (the scheduler ends every chain with CACHE_LAST),
  // and so does a die reset.
  assign upd_ch_clr = f_ch_clr || upd_reset ||
                      (w_ld && !((op_kind == OPK_READ) && (op_cache != CACHE_NONE) && !op_mp &&
                                 (op_nreads != 2'd3)));
  assign upd_offline_clr = f_ready && !cx_recov_q && (cx_bseg_q == SEG_RESET) &&
                           (cx_kind_q == OPK_RESET);

  assign al_req = (cx_state_q == CX_ALLOC);
  assign al_n = sl_al_n;

  assign fr_req = (cx_state_q == CX_FREE);
  assign fr_slot = sl_fr_slot;

  assign dn_req = (cx_state_q == CX_DONE) || (cx_state_q == CX_DONE_AUX);
  assign dn_kind      = (cx_state_q == CX_DONE_AUX) ? (sp_aux_res ? OPK_RESUME : OPK_SUSPEND) :
                                                      cx_kind_q;
  assign dn_tag = (cx_state_q == CX_DONE_AUX) ? sp_aux_tag : cx_tag_q;
  assign dn_tag2 = cx_tag2_q;
  assign dn_mp = (cx_state_q == CX_DONE) && cx_mp_q;
  assign dn_status = (cx_state_q == CX_DONE_AUX) ? ST_OK : rp_result;
  assign dn_data = rp_data;
  assign dn_offline = (cx_state_q == CX_DONE) && rp_offline;
  assign dn_susp_done = (cx_state_q == CX_DONE_AUX) && !sp_aux_res && sp_fin;

  assign cx_busy = (cx_state_q != CX_IDLE);
  assign cx_kind = cx_kind_q;
  assign cx_holds_pe  = (cx_state_q != CX_IDLE) && (cx_state_q != CX_DONE) &&
                        (cx_state_q != CX_DONE_AUX) && (cx_state_q != CX_SUSP) && w_pe &&
                        !sp_pend;
  assign cx_suspended = (cx_state_q == CX_SUSP);
  assign cx_resolving = sp_pend;

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CODES; gc = gc + 1) begin : g_code_busy
      assign cx_code_busy[gc] = (cx_state_q != CX_IDLE) && (cx_code_q == gc) &&
                                ((cx_kind_q == OPK_READ) || (cx_kind_q == OPK_PROGRAM));
    end
  endgenerate

endmodule
