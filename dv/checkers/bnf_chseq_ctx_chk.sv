// bnf_chseq_ctx_chk: bound checker of bnf_chseq_ctx (one sequencer engine).
//
// Checks the engine's requests (bus request, slot reservation, slot release, done) are held
// with stable payload until answered, that every event arrives only in the state that expects
// it (grant in CX_REQ, segment end in CX_RUN, SYNC in CX_SYNC, status bytes in CX_ST, slot
// grants in CX_GNT, a load only when idle, a suspend only for a held program or erase, a resume
// only when suspended), that a read's data-out segment is granted only with its slots reserved,
// that CRC verdicts do not outnumber the plane's codewords, that the state encoding is legal
// and that the busy timer only counts in a busy wait. Of the flow decisions
// (bnf_chseq_ctx_flow): a busy wait ends only in the busy wait or on a status byte, a retry only
// below the retry limit, a plane advance never with the finish, a slot release only when the die
// goes offline or plane one of a multi-plane program failed its CRC (and then no plane advance),
// and a suspend command only for a program or erase outside a time-out reset.
// Suspend ("Suspend and resume"): the suspend is decided (its command requested, or withdrawn)
// only in the operation's main busy wait (not in a time-out reset, a multi-plane tDBSY, the
// reset after a CRC mismatch or the close of a chain); a suspend segment is granted only for a
// pending suspend op; the suspend op's done is OK, or, withdrawn, of kind OPK_SUSPEND with
// status ABORTED and susp_done = 0; a withdrawn suspend had no suspend segment since its load
// (one sent before an erase's time-out retry is sent again, not withdrawn), a suspend that
// holds the operation had one; a withdrawal keeps the busy timer running, does not reload the
// ready/busy guard, and returns the engine to its busy wait.
// Cache reads ("Cache reads"): an operation outside the chain (not a reset) that finds its die's
// chain open gets no segment but the closing 3Fh (or a poll, or a time-out reset) until the chain
// is closed, and only a read of a chain opens or moves the chain.
module bnf_chseq_ctx_chk #(
    parameter int NUM_TAGS  = 64,
    parameter int BUF_SLOTS = 128
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [                  3:0] cx_state_q,
    input logic                         op_ld,
    input logic                         susp_ld,
    input logic                         resume_go,
    input logic                         cx_holds_pe,
    input logic                         cx_req,
    input logic                         cx_gnt,
    input logic                         cx_seg_end,
    input logic [                  3:0] cx_seg,
    input logic                         cx_slots_got_q,
    input logic                         ev_sync,
    input logic                         ev_st,
    input logic                         ev_crc,
    input logic [                  3:0] cx_crc_cnt_q,
    input logic [                  3:0] w_cnt,
    input logic                         al_req,
    input logic [                  3:0] al_n,
    input logic                         al_acc,
    input logic                         al_wd,
    input logic                         agnt_vld,
    input logic                         fr_req,
    input logic [$clog2(BUF_SLOTS)-1:0] fr_slot,
    input logic                         fr_ack,
    input logic                         dn_req,
    input logic [                  3:0] dn_kind,
    input logic [ $clog2(NUM_TAGS)-1:0] dn_tag,
    input logic [                  7:0] dn_status,
    input logic [                 31:0] dn_data,
    input logic                         dn_susp_done,
    input logic                         dn_ack,
    input logic                         cx_inbusy_q,
    input logic                         f_ready,
    input logic                         f_retry,
    input logic [                  3:0] cx_retry_q,
    input logic [                  3:0] cfg_retry_max,
    input logic                         f_finish,
    input logic                         f_plane_adv,
    input logic                         f_free_start,
    input logic                         f_offline,
    input logic                         f_susp_run_set,
    input logic                         f_enter_busy,
    input logic                         sp_pend,
    input logic                         w_pe,
    input logic                         w_tmp,
    input logic                         cx_recov_q,
    input logic                         cx_close_q,
    input logic [                  3:0] cx_bseg_q,
    input logic                         die_ch_open,
    input logic                         upd_ch_set,
    input logic [                  3:0] cx_kind_q,
    input logic [                  1:0] cx_cache_q,
    input logic                         cx_mp_q,
    input logic                         cx_soft_q,
    input logic                         cx_plane_q,
    input logic                         cx_crc_bad_q
);

  import bnf_chk_pkg::chk_fail;

  // Engine states ("Channel sequencer", "Engine states")
  localparam logic [3:0] CX_IDLE = 4'd0;
  localparam logic [3:0] CX_REQ = 4'd3;
  localparam logic [3:0] CX_RUN = 4'd4;
  localparam logic [3:0] CX_SYNC = 4'd5;
  localparam logic [3:0] CX_BUSY = 4'd6;
  localparam logic [3:0] CX_ST = 4'd7;
  localparam logic [3:0] CX_ALLOC = 4'd8;
  localparam logic [3:0] CX_GNT = 4'd9;
  localparam logic [3:0] CX_FREE = 4'd10;
  localparam logic [3:0] CX_DONE_AUX = 4'd11;
  localparam logic [3:0] CX_SUSP = 4'd13;
  localparam logic [3:0] CX_SWRES = 4'd14;
  localparam logic [3:0] SEG_RDDATA = 4'd1;
  localparam logic [3:0] SEG_PROG = 4'd2;
  localparam logic [3:0] SEG_SUSPEND = 4'd11;
  localparam logic [3:0] SEG_RESET = 4'd4;
  localparam logic [3:0] SEG_POLL = 4'd7;
  localparam logic [3:0] SEG_CACHE_END = 4'd14;
  localparam logic [3:0] OPK_READ = 4'd0;
  localparam logic [3:0] OPK_PROGRAM = 4'd1;
  localparam logic [3:0] OPK_RESET = 4'd3;
  localparam logic [3:0] OPK_SUSPEND = 4'd8;
  localparam logic [3:0] OPK_SWEEP = 4'd10;
  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_ABORTED = 8'h0A;
  localparam logic [1:0] CACHE_NONE = 2'd0;
  localparam logic [3:0] SEG_RDDATA_C = 4'd15;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  // Sampling. The simulator copies every variable that a concurrent assertion reads into its
  // sampled-value store at every time step (each edge of the core clock and of every PHY
  // clock), whatever the assertion's clock. So each property below reads one bit of pr_ok,
  // computed from the inputs by the block that follows: its value sampled at a core clock edge
  // is the property's expression on the inputs sampled there. The payload of a request that
  // waits is kept for the next cycle in a register loaded only while the request waits, which
  // is what $stable compared.
  localparam int PR_STATE_LEGAL = 0;
  localparam int PR_REQ_HOLD = 1;
  localparam int PR_ALLOC_HOLD = 2;
  localparam int PR_FREE_HOLD = 3;
  localparam int PR_DONE_HOLD = 4;
  localparam int PR_RDDATA_RESERVED = 5;
  localparam int PR_GNT_STATE = 6;
  localparam int PR_SEG_END_STATE = 7;
  localparam int PR_SYNC_STATE = 8;
  localparam int PR_ST_STATE = 9;
  localparam int PR_AGNT_STATE = 10;
  localparam int PR_ACC_STATE = 11;
  localparam int PR_FR_STATE = 12;
  localparam int PR_DN_ACK_REQ = 13;
  localparam int PR_LOAD_IDLE = 14;
  localparam int PR_SUSP_HELD = 15;
  localparam int PR_RESUME_SUSP = 16;
  localparam int PR_CRC_COUNT = 17;
  localparam int PR_TIMER_BUSY = 18;
  localparam int PR_READY_STATE = 19;
  localparam int PR_RETRY_LIMIT = 20;
  localparam int PR_FINISH_PLANE = 21;
  localparam int PR_FREE_OFFLINE = 22;
  localparam int PR_P1_CRC_NO_ADV = 23;
  localparam int PR_SUSP_PE = 24;
  localparam int PR_CLOSE_FIRST = 25;
  localparam int PR_CHAIN_SET = 26;
  localparam int PR_SUSP_MAIN = 27;
  localparam int PR_SUSP_SEG_PEND = 28;
  localparam int PR_AUX_FIELDS = 29;
  localparam int PR_WD_NO_SEG = 30;
  localparam int PR_HELD_SEG = 31;
  localparam int PR_WD_TIMER = 32;
  localparam int PR_WD_NO_GUARD = 33;
  localparam int PR_WD_RET_BUSY = 34;
  localparam int PR_N = 35;

  localparam int DONE_W = 4 + $clog2(NUM_TAGS) + 8 + 32;

  logic [             PR_N-1:0] pr_ok;

  // Requests that waited at the last edge, and their payloads then.
  logic                         req_wait_q;
  logic                         alloc_wait_q;
  logic                         free_wait_q;
  logic                         done_wait_q;
  logic [                  3:0] req_seg_q;
  logic [                  3:0] alloc_n_q;
  logic [$clog2(BUF_SLOTS)-1:0] free_slot_q;
  logic [           DONE_W-1:0] done_pay_q;

  logic                         req_wait;
  logic                         alloc_wait;
  logic                         free_wait;
  logic                         done_wait;
  logic [           DONE_W-1:0] done_pay;

  assign req_wait   = cx_req && !cx_gnt;
  assign alloc_wait = al_req && !al_acc;
  assign free_wait  = fr_req && !fr_ack;
  assign done_wait  = dn_req && !dn_ack;
  assign done_pay   = {dn_kind, dn_tag, dn_status, dn_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q   <= 1'b0;
      alloc_wait_q <= 1'b0;
      free_wait_q  <= 1'b0;
      done_wait_q  <= 1'b0;
    end else begin
      req_wait_q   <= req_wait;
      alloc_wait_q <= alloc_wait;
      free_wait_q  <= free_wait;
      done_wait_q  <= done_wait;
    end
  end

  always @(posedge clk) begin
    if (req_wait) req_seg_q <= cx_seg;
    if (alloc_wait) alloc_n_q <= al_n;
    if (free_wait) free_slot_q <= fr_slot;
    if (done_wait) done_pay_q <= done_pay;
  end

  // Plane one's CRC mismatch in a multi-plane program ends the operation: plane two is never
  // sent, and its staged slots are released ("Multi-plane commands").
  logic p1_crc;
  assign p1_crc = (cx_kind_q == OPK_PROGRAM) && cx_mp_q && !cx_plane_q && cx_crc_bad_q;

  // A read that belongs to a cache-read chain.
  logic chain_rd;
  assign chain_rd = (cx_kind_q == OPK_READ) && (cx_cache_q != CACHE_NONE) && !cx_mp_q && !cx_soft_q;

  // Suspend: the main busy wait of a program or erase, where the engine acts on a suspend op
  // (not a time-out reset, the tDBSY wait of a multi-plane command's plane one, the reset after
  // a program's CRC mismatch or the close of a chain left open).
  logic main_wait;
  assign main_wait = (cx_state_q == CX_BUSY) && w_pe && !cx_recov_q && !cx_close_q &&
                     !(w_tmp && !cx_plane_q) && !((cx_bseg_q == SEG_PROG) && cx_crc_bad_q);

  // The suspend op's done (CX_DONE_AUX with kind OPK_SUSPEND), the withdrawn one (status
  // ABORTED), and the one that leaves the operation held (OK, susp_done = 0).
  logic aux_done;
  logic wd_done;
  logic held_done;
  assign aux_done  = dn_req && (cx_state_q == CX_DONE_AUX);
  assign wd_done   = aux_done && (dn_kind == OPK_SUSPEND) && (dn_status == ST_ABORTED);
  assign held_done = aux_done && (dn_kind == OPK_SUSPEND) && (dn_status == ST_OK) && !dn_susp_done;

  // A suspend segment was granted since the suspend op was loaded (also before a time-out
  // reset and retry of the operation). The engine was in its main busy wait at the last edge; a
  // withdrawn done was presented, and acknowledged, at the last edge.
  logic susp_sent_q;
  logic main_wait_q;
  logic wd_done_q;
  logic wd_ack_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      susp_sent_q <= 1'b0;
      main_wait_q <= 1'b0;
      wd_done_q   <= 1'b0;
      wd_ack_q    <= 1'b0;
    end else begin
      if (susp_ld) susp_sent_q <= 1'b0;
      else if (cx_gnt && (cx_seg == SEG_SUSPEND)) susp_sent_q <= 1'b1;
      main_wait_q <= main_wait;
      wd_done_q   <= wd_done;
      wd_ack_q    <= wd_done && dn_ack;
    end
  end

  // Requests held until served, events in their states.
  always_comb begin
    pr_ok[PR_STATE_LEGAL] = cx_state_q <= CX_SWRES;
    pr_ok[PR_REQ_HOLD] = !req_wait_q || (cx_req && (cx_seg == req_seg_q));
    pr_ok[PR_ALLOC_HOLD] = !alloc_wait_q || (al_req && (al_n == alloc_n_q)) || al_wd;
    pr_ok[PR_FREE_HOLD] = !free_wait_q || (fr_req && (fr_slot == free_slot_q));
    pr_ok[PR_DONE_HOLD] = !done_wait_q || (dn_req && (done_pay == done_pay_q));
    pr_ok[PR_RDDATA_RESERVED] =
        !(cx_gnt && ((cx_seg == SEG_RDDATA) || (cx_seg == SEG_RDDATA_C))) || cx_slots_got_q;
    pr_ok[PR_GNT_STATE] = !cx_gnt || (cx_state_q == CX_REQ);
    pr_ok[PR_SEG_END_STATE] = !cx_seg_end || (cx_state_q == CX_RUN);
    pr_ok[PR_SYNC_STATE] = !ev_sync || (cx_state_q == CX_SYNC);
    pr_ok[PR_ST_STATE] = !ev_st || (cx_state_q == CX_ST);
    pr_ok[PR_AGNT_STATE] = !agnt_vld || (cx_state_q == CX_GNT);
    pr_ok[PR_ACC_STATE] = !al_acc || (cx_state_q == CX_ALLOC);
    pr_ok[PR_FR_STATE] = !fr_ack || (cx_state_q == CX_FREE);
    pr_ok[PR_DN_ACK_REQ] = !dn_ack || dn_req;
    pr_ok[PR_LOAD_IDLE] = !op_ld || (cx_state_q == CX_IDLE);
    pr_ok[PR_SUSP_HELD] = !susp_ld || cx_holds_pe;
    pr_ok[PR_RESUME_SUSP] = !resume_go || (cx_state_q == CX_SUSP);
    pr_ok[PR_CRC_COUNT] = !ev_crc || (cx_crc_cnt_q < w_cnt);
    pr_ok[PR_TIMER_BUSY] = !cx_inbusy_q || (cx_state_q != CX_IDLE);
    // flow decisions and the cache-read chain
    pr_ok[PR_READY_STATE] = !f_ready || (cx_state_q == CX_BUSY) || (cx_state_q == CX_ST);
    pr_ok[PR_RETRY_LIMIT] = !f_retry || (cx_retry_q < cfg_retry_max);
    pr_ok[PR_FINISH_PLANE] = !(f_finish && f_plane_adv);
    // A sweep returns its one slot at every end.
    pr_ok[PR_FREE_OFFLINE] = !f_free_start ||
        (f_finish && (f_offline || p1_crc || (cx_kind_q == OPK_SWEEP)));
    pr_ok[PR_P1_CRC_NO_ADV] = !p1_crc || !f_plane_adv;
    pr_ok[PR_SUSP_PE] = !f_susp_run_set || (w_pe && !cx_recov_q);
    pr_ok[PR_CLOSE_FIRST] =
        !(cx_gnt && die_ch_open && !chain_rd && (cx_kind_q != OPK_RESET)) ||
        (cx_seg == SEG_CACHE_END) || (cx_seg == SEG_POLL) || (cx_seg == SEG_RESET);
    pr_ok[PR_CHAIN_SET] = !upd_ch_set || chain_rd;
    // suspend decisions and the suspend op's done
    pr_ok[PR_SUSP_MAIN] = (!f_susp_run_set || main_wait) &&
        (!(wd_done && !wd_done_q) || main_wait_q);
    pr_ok[PR_SUSP_SEG_PEND] = !(cx_gnt && (cx_seg == SEG_SUSPEND)) || sp_pend;
    pr_ok[PR_AUX_FIELDS] = !aux_done || (dn_status == ST_OK) ||
        ((dn_status == ST_ABORTED) && (dn_kind == OPK_SUSPEND) && !dn_susp_done);
    pr_ok[PR_WD_NO_SEG] = !wd_done || !susp_sent_q;
    pr_ok[PR_HELD_SEG] = !held_done || susp_sent_q;
    pr_ok[PR_WD_TIMER] = !wd_done || cx_inbusy_q;
    pr_ok[PR_WD_NO_GUARD] = !(wd_done && dn_ack && f_enter_busy);
    pr_ok[PR_WD_RET_BUSY] = !wd_ack_q || (cx_state_q == CX_BUSY);
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_STATE_LEGAL])
  else chk_fail($sformatf("%m: illegal engine state %0d", cx_state_q));

  // ---------------------------------------------------------------- requests held until served
  a_req_hold :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_REQ_HOLD])
  else chk_fail($sformatf("%m: bus request dropped or changed before its grant"));

  // A first read that gives its die back withdraws its request (al_wd) instead.
  a_alloc_hold :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_ALLOC_HOLD])
  else chk_fail($sformatf("%m: slot reservation dropped or changed before acceptance"));

  a_free_hold :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_FREE_HOLD])
  else chk_fail($sformatf("%m: slot release dropped or changed before acceptance"));

  a_done_hold :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_DONE_HOLD])
  else chk_fail($sformatf("%m: done dropped or changed before acceptance"));

  // A read's data-out segment goes on the bus only after all its slots are reserved.
  a_rddata_reserved :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_RDDATA_RESERVED])
  else chk_fail($sformatf("%m: data-out segment granted before its slots were reserved"));

  // ---------------------------------------------------------------- events in their states
  a_gnt_state :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_GNT_STATE])
  else chk_fail($sformatf("%m: bus grant in state %0d", cx_state_q));

  a_seg_end_state :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_SEG_END_STATE])
  else chk_fail($sformatf("%m: segment end in state %0d", cx_state_q));

  a_sync_state :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_SYNC_STATE])
  else chk_fail($sformatf("%m: SYNC in state %0d", cx_state_q));

  a_st_state :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_ST_STATE])
  else chk_fail($sformatf("%m: status byte in state %0d", cx_state_q));

  a_agnt_state :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_AGNT_STATE])
  else chk_fail($sformatf("%m: slot grant in state %0d", cx_state_q));

  a_acc_state :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_ACC_STATE])
  else chk_fail($sformatf("%m: reservation accepted in state %0d", cx_state_q));

  a_fr_state :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_FR_STATE])
  else chk_fail($sformatf("%m: release accepted in state %0d", cx_state_q));

  a_dn_ack_req :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_DN_ACK_REQ])
  else chk_fail($sformatf("%m: done acknowledged without a request"));

  a_load_idle :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_LOAD_IDLE])
  else chk_fail($sformatf("%m: operation loaded in state %0d", cx_state_q));

  a_susp_held :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_SUSP_HELD])
  else chk_fail($sformatf("%m: suspend for an engine without a program or erase"));

  a_resume_susp :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_RESUME_SUSP])
  else chk_fail($sformatf("%m: resume in state %0d", cx_state_q));

  a_crc_count :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_CRC_COUNT])
  else chk_fail($sformatf("%m: more CRC verdicts than codewords (%0d)", w_cnt));

  a_timer_busy :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_TIMER_BUSY])
  else chk_fail($sformatf("%m: busy timer running while idle"));

  // ---------------------------------------------------------------- flow decisions
  a_ready_state :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_READY_STATE])
  else chk_fail($sformatf("%m: busy wait ended in state %0d", cx_state_q));

  a_retry_limit :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_RETRY_LIMIT])
  else chk_fail($sformatf("%m: retry %0d beyond the limit %0d", cx_retry_q, cfg_retry_max));

  a_finish_plane :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_FINISH_PLANE])
  else chk_fail($sformatf("%m: plane advance and finish in one cycle"));

  a_free_offline :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_FREE_OFFLINE])
  else chk_fail($sformatf("%m: slot release without the die going offline or a CRC mismatch"));

  a_p1_crc_no_adv :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_P1_CRC_NO_ADV])
  else chk_fail($sformatf("%m: plane two started after plane one's CRC mismatch"));

  a_susp_pe :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_SUSP_PE])
  else chk_fail($sformatf("%m: suspend command outside a program or erase busy wait"));

  // ---------------------------------------------------------------- cache-read chain
  a_close_first :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_CLOSE_FIRST])
  else chk_fail($sformatf("%m: segment %0d granted on a die whose chain is left open", cx_seg));

  a_chain_set :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_CHAIN_SET])
  else chk_fail($sformatf("%m: cache-read chain moved by an operation outside a chain"));

  // ---------------------------------------------------------------- suspend and its withdrawal
  a_susp_main :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_SUSP_MAIN])
  else chk_fail($sformatf("%m: suspend decided outside the operation's main busy wait"));

  a_susp_seg_pend :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_SUSP_SEG_PEND])
  else chk_fail($sformatf("%m: suspend segment granted without a pending suspend op"));

  a_aux_fields :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_AUX_FIELDS])
  else
    chk_fail($sformatf(
             "%m: suspend or resume done kind %0d status %0h susp_done %0b",
             dn_kind,
             dn_status,
             dn_susp_done
             ));

  a_wd_no_seg :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_WD_NO_SEG])
  else chk_fail($sformatf("%m: withdrawn suspend after a suspend segment"));

  a_held_seg :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_HELD_SEG])
  else chk_fail($sformatf("%m: operation held suspended without a suspend segment"));

  a_wd_timer :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_WD_TIMER])
  else chk_fail($sformatf("%m: busy timer stopped by a withdrawn suspend"));

  a_wd_no_guard :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_WD_NO_GUARD])
  else chk_fail($sformatf("%m: ready/busy guard reloaded after a withdrawn suspend"));

  a_wd_ret_busy :
  assert property (@(posedge clk) disable iff (chk_off) pr_ok[PR_WD_RET_BUSY])
  else chk_fail($sformatf("%m: state %0d after a withdrawn suspend's done", cx_state_q));

endmodule

bind bnf_chseq_ctx bnf_chseq_ctx_chk #(
    .NUM_TAGS (NUM_TAGS),
    .BUF_SLOTS(BUF_SLOTS)
) u_bnf_chseq_ctx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cx_state_q    (cx_state_q),
    .op_ld         (op_ld),
    .susp_ld       (susp_ld),
    .resume_go     (resume_go),
    .cx_holds_pe   (cx_holds_pe),
    .cx_req        (cx_req),
    .cx_gnt        (cx_gnt),
    .cx_seg_end    (cx_seg_end),
    .cx_seg        (cx_seg),
    .cx_slots_got_q(sl_slots_got),
    .ev_sync       (ev_sync),
    .ev_st         (ev_st),
    .ev_crc        (ev_crc),
    .cx_crc_cnt_q  (cx_crc_cnt_q),
    .w_cnt         (w_cnt),
    .al_req        (al_req),
    .al_n          (al_n),
    .al_acc        (al_acc),
    .al_wd         (al_wd),
    .agnt_vld      (agnt_vld),
    .fr_req        (fr_req),
    .fr_slot       (fr_slot),
    .fr_ack        (fr_ack),
    .dn_req        (dn_req),
    .dn_kind       (dn_kind),
    .dn_tag        (dn_tag),
    .dn_status     (dn_status),
    .dn_data       (dn_data),
    .dn_susp_done  (dn_susp_done),
    .dn_ack        (dn_ack),
    .cx_inbusy_q   (bt_inbusy),
    .f_ready       (f_ready),
    .f_retry       (f_retry),
    .cx_retry_q    (cx_retry_q),
    .cfg_retry_max (cfg_retry_max),
    .f_finish      (f_finish),
    .f_plane_adv   (f_plane_adv),
    .f_free_start  (f_free_start),
    .f_offline     (f_offline),
    .f_susp_run_set(f_susp_run_set),
    .f_enter_busy  (f_enter_busy),
    .sp_pend       (sp_pend),
    .w_pe          (w_pe),
    .w_tmp         (w_tmp),
    .cx_recov_q    (cx_recov_q),
    .cx_close_q    (cx_close_q),
    .cx_bseg_q     (cx_bseg_q),
    .die_ch_open   (die_ch_open),
    .upd_ch_set    (upd_ch_set),
    .cx_kind_q     (cx_kind_q),
    .cx_cache_q    (cx_cache_q),
    .cx_mp_q       (cx_mp_q),
    .cx_soft_q     (cx_soft_q),
    .cx_plane_q    (cx_plane_q),
    .cx_crc_bad_q  (cx_crc_bad_q)
);
