// bnf_sched_ent: the die scheduler's entries (the Die scheduler page, "Entries", rules 2-4, 8,
// "Reads in recovery").
//
// Function: holds the NE = NUM_TAGS + NRR entries in flops: state bits (valid, predecessor
//   wait, latest for its block, successor link and whether it is read after read, issued,
//   aborted, aged), the payload written at insertion, the per-tag fields (feature address and
//   data, staged slots and count, staging error, ring, the reads a program or erase waits for,
//   the hold of a read on one) and the per-re-read fields (tag, context, offset set, soft flag,
//   free list). Applies the insertion update (with the queue class of a read behind a program
//   or erase of its block), the releases (a done and a leaving head, with the successor
//   release; an issue, with the release over a read-after-read link), the closing of held
//   reads, the staging reports and the abort marks, and derives each entry's eligibility flags
//   (a first read is not eligible while its die serves the re-reads it was given back for).
//   Marks the reads of a die's read queues accepted up to the cycle in which its suspended
//   program or erase ended (d_rdf_mark) and tells per die whether a marked read is queued
//   (d_rdf_wait_q).
// Latency: every update lands at the end of its cycle; a read's close (leave, done, last
//   codeword report) is registered and counted off its program or erase one cycle later;
//   e_aged is registered (one cycle behind the time base); the flags are combinational from
//   the registers; d_rdf_wait_q is registered, one cycle behind the marks, and set in the two
//   cycles after d_rdf_mark, while the marks of the insertion pipeline are written.
// Handshakes: none (dh_stg and qm_abort are always accepted by the scheduler).
`include "bnf_assert.vh"

module bnf_sched_ent #(
    parameter integer NDIE      = 32,
    parameter integer NUM_TAGS  = 64,
    parameter integer NRR       = 16,
    parameter integer BUF_SLOTS = 128
) (
    // clock and reset
    input  wire                                           clk,
    input  wire                                           rst_n,
    // configuration
    input  wire [                                   15:0] cfg_age_limit,
    // accepted inputs and the insertion update stage (bnf_sched_ins)
    input  wire                                           qm_cmd_valid,
    input  wire [                   $clog2(NUM_TAGS)-1:0] qm_cmd_tag,
    input  wire [                                    1:0] qm_cmd_ring,
    input  wire [                                    7:0] qm_cmd_faddr,
    input  wire [                                   31:0] qm_cmd_fdata,
    input  wire                                           acc_cmd,
    input  wire                                           acc_rr,
    input  wire [                        $clog2(NRR)-1:0] rr_pick_i,
    input  wire [               $clog2(NUM_TAGS+NRR)-1:0] rr_pick_e,
    input  wire [                   $clog2(NUM_TAGS)-1:0] rc_rd_tag,
    input  wire [                  $clog2(BUF_SLOTS)-1:0] rc_rd_ctx,
    input  wire [                                    3:0] rc_rd_oset,
    input  wire                                           rc_rd_soft,
    input  wire                                           ins_v_q,
    input  wire                                           ins_upd_q,
    input  wire [                                    1:0] ins_cls_q,
    input  wire [               $clog2(NUM_TAGS+NRR)-1:0] ins_e_q,
    input  wire                                           ins_rr_q,
    input  wire [                       $clog2(NDIE)-1:0] ins_die_q,
    input  wire [                                    3:0] ins_kind_q,
    input  wire [                                   19:0] ins_row_q,
    input  wire [                                    2:0] ins_cws_q,
    input  wire [                                    3:0] ins_cwc_q,
    input  wire [                                    1:0] ins_code_q,
    input  wire                                           ins_blk_q,
    input  wire [                       NUM_TAGS+NRR-1:0] ins_match_q,
    input  wire [                           NUM_TAGS-1:0] ins_rdm_q,
    // the queue class of the entry that the update stage writes (to bnf_sched_queue)
    output wire [                                    1:0] ins_cls_upd,
    // reads in recovery (bnf_sched_rtrk): per tag, and a report that ended a tag's recovery
    input  wire [                           NUM_TAGS-1:0] t_rcv,
    // per die: its first reads wait for its queued re-reads (a first read gave the die back)
    input  wire [                               NDIE-1:0] d_rrf,
    // per die: its suspended program or erase ended in the last cycle (mark its reads); a
    // marked read of the die is queued (registered)
    input  wire [                               NDIE-1:0] d_rdf_mark,
    output reg  [                               NDIE-1:0] d_rdf_wait_q,
    input  wire                                           rc_close,
    input  wire [                   $clog2(NUM_TAGS)-1:0] rc_close_tag,
    // read commands not closed (queued, on the die, or with codewords in recovery), tag t
    output wire [                           NUM_TAGS-1:0] e_rd_open,
    // releases: the accepted done's entry, the leaving head
    input  wire                                           dn_rel,
    // a requeue done: the entry dn_entry is no longer issued; its queue class
    input  wire                                           dn_rq,
    output wire [                                    1:0] dn_cls,
    input  wire [               $clog2(NUM_TAGS+NRR)-1:0] dn_entry,
    input  wire                                           ex_leave,
    input  wire [               $clog2(NUM_TAGS+NRR)-1:0] ex_entry,
    // issues: the chosen entry (ex_issue) and a pair's partner (ex_pair)
    input  wire                                           ex_issue,
    input  wire                                           ex_pair,
    input  wire [               $clog2(NUM_TAGS+NRR)-1:0] ex_e2,
    // staged program codewords from the DMA
    input  wire                                           dh_stg_valid,
    input  wire [                   $clog2(NUM_TAGS)-1:0] dh_stg_tag,
    input  wire [                                    2:0] dh_stg_cw,
    input  wire [                  $clog2(BUF_SLOTS)-1:0] dh_stg_slot,
    input  wire                                           dh_stg_err,
    input  wire                                           dh_stg_sinc,
    // abort broadcast
    input  wire                                           qm_abort_valid,
    input  wire [                   $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    // entry state, entry e in [e*W +: W]
    output wire [                       NUM_TAGS+NRR-1:0] e_valid,
    output wire [                       NUM_TAGS+NRR-1:0] e_latest,
    output wire [                       NUM_TAGS+NRR-1:0] e_abort,
    output wire [                       NUM_TAGS+NRR-1:0] e_aged,
    output wire [        (NUM_TAGS+NRR)*$clog2(NDIE)-1:0] e_die,
    output wire [                   (NUM_TAGS+NRR)*4-1:0] e_kind,
    output wire [                  (NUM_TAGS+NRR)*20-1:0] e_row,
    output wire [                  (NUM_TAGS+NRR)*12-1:0] e_block,
    output wire [                   (NUM_TAGS+NRR)*3-1:0] e_cws,
    output wire [                   (NUM_TAGS+NRR)*4-1:0] e_cwc,
    output wire [                   (NUM_TAGS+NRR)*2-1:0] e_code,
    // successor links: the successor and whether a read-after-read link to it is kept
    output wire [(NUM_TAGS+NRR)*$clog2(NUM_TAGS+NRR)-1:0] e_succ,
    output wire [                       NUM_TAGS+NRR-1:0] e_succ_rar,
    // queued (valid, not issued), the successor link bit, the queue the entry was written into
    output wire [                       NUM_TAGS+NRR-1:0] e_queued,
    output wire [                       NUM_TAGS+NRR-1:0] e_succ_v,
    output wire [                   (NUM_TAGS+NRR)*2-1:0] e_cls,
    // per-entry flags for the arbitration
    output wire [                       NUM_TAGS+NRR-1:0] f_elig,
    output wire [                       NUM_TAGS+NRR-1:0] f_drain,
    output wire [                       NUM_TAGS+NRR-1:0] f_free,
    output wire [                       NUM_TAGS+NRR-1:0] f_reset,
    output wire [                       NUM_TAGS+NRR-1:0] f_stg_wait,
    output wire [                       NUM_TAGS+NRR-1:0] f_pred_wait,
    // tag fields, tag t in [t*W +: W]
    output wire [                         NUM_TAGS*8-1:0] t_faddr,
    output wire [                        NUM_TAGS*32-1:0] t_fdata,
    output wire [       NUM_TAGS*8*$clog2(BUF_SLOTS)-1:0] t_slots,
    output wire [                         NUM_TAGS*8-1:0] t_stg_mask,
    output wire [                           NUM_TAGS-1:0] t_stg_err,
    output wire [                           NUM_TAGS-1:0] t_stg_sinc,
    output wire [                           NUM_TAGS-1:0] t_bg,
    // an abort broadcast in this cycle or one of the last three (the arbitration stages may hold
    // a decision taken before its marks)
    output wire                                           ab_recent,
    // re-read fields, re-read entry r in [r*W +: W]
    output wire [               NRR*$clog2(NUM_TAGS)-1:0] r_tag,
    output wire [              NRR*$clog2(BUF_SLOTS)-1:0] r_ctx,
    output wire [                              NRR*4-1:0] r_oset,
    output wire [                                NRR-1:0] r_soft,
    output wire [                                NRR-1:0] r_free
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NE = NUM_TAGS + NRR;
  localparam integer EW = $clog2(NE);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer CTX_W = SLOT_W;
  localparam integer DIE_W = $clog2(NDIE);
  localparam [EW-1:0] NT_E = NUM_TAGS[EW-1:0];  // first re-read entry
  localparam integer RW_W = TAG_W + 1;  // reads a program or erase waits for, 0 .. NUM_TAGS

  `BNF_ELAB_CHECK(g_chk_nrr, NRR >= 2)

  integer i;

  // ============================================================================================
  // Entry state (flops). Entries below NUM_TAGS are tags; the others are re-reads.
  // ============================================================================================
  reg [NE-1:0] e_valid_q;
  reg [NE-1:0] e_predw_q;  // waits for its predecessor's array operation
  reg [NE-1:0] e_latest_q;  // youngest outstanding command to its block
  reg [NE-1:0] e_succ_v_q;  // has a successor waiting on it
  reg [NE-1:0] e_succ_rd_q;  // that link is read after read (released at this entry's issue)
  reg [NE-1:0] e_iss_q;  // issued: on the die (or held by the suspend controller)
  reg [NE-1:0] e_abort_q;
  reg [NE-1:0] e_aged_q;
  reg [DIE_W-1:0] e_die_q[0:NE-1];
  reg [3:0] e_kind_q[0:NE-1];
  reg [19:0] e_row_q[0:NE-1];
  reg [2:0] e_cws_q[0:NE-1];
  reg [3:0] e_cwc_q[0:NE-1];
  reg [1:0] e_code_q[0:NE-1];
  reg [15:0] e_ts_q[0:NE-1];
  reg [EW-1:0] e_succ_q[0:NE-1];
  reg [1:0] e_cls_q[0:NE-1];  // the queue the entry was written into
  // Tag entries only
  reg [7:0] t_faddr_q[0:NUM_TAGS-1];
  reg [31:0] t_fdata_q[0:NUM_TAGS-1];
  reg [8*SLOT_W-1:0] t_slots_q[0:NUM_TAGS-1];
  reg [3:0] t_stg_cnt_q[0:NUM_TAGS-1];
  reg [7:0] t_stg_mask_q[0:NUM_TAGS-1];  // codewords staged (by index within the page)
  reg [NUM_TAGS-1:0] t_stg_err_q;
  // The staging failure is a parity program's incomplete stripe (the Cross-die XOR parity page).
  reg [NUM_TAGS-1:0] t_stg_sinc_q;
  reg [NUM_TAGS-1:0] t_bg_q;  // command of the background ring (class of its re-reads)
  reg [RW_W-1:0] t_rw_cnt_q[0:NUM_TAGS-1];  // a program's or erase's reads not yet closed
  reg [NUM_TAGS-1:0] t_rh_q;  // a read whose close is counted off a program or erase
  reg [EW-1:0] t_rh_e_q[0:NUM_TAGS-1];  // that program or erase
  // Re-read entries only
  reg [TAG_W-1:0] r_tag_q[0:NRR-1];
  reg [CTX_W-1:0] r_ctx_q[0:NRR-1];
  reg [3:0] r_oset_q[0:NRR-1];
  reg [NRR-1:0] r_soft_q;
  reg [NRR-1:0] r_free_q;  // free re-read entries

  // Abort broadcasts of the last three cycles
  reg [2:0] ab_dly_q;

  // First reads held for their die's re-reads (registered from the die's re-reads-first bit,
  // so that the die select does not lengthen the eligibility paths): an entry written by the
  // insertion takes it from its insertion fields. The bit of a die is set by a requeue done,
  // and the die stays busy until the cycle after it, so the register is in time for the die's
  // next candidate.
  reg [NUM_TAGS-1:0] t_rrm_q;

  // Reads first after a suspended operation (S9): the reads of a die's host-read and
  // background-read queues accepted up to the cycle in which its suspended program or erase
  // ended are marked: in the cycle after it (d_rdf_mark) the queued ones and the one in the
  // update stage, in the cycle after that (rdf_mark2_q) the one in the update stage (accepted in
  // the cycle of the end). A mark clears when its entry is released (its done or its leave), so
  // a marked read that gives its die back (R8) is still marked when it is queued again. Only
  // queued marked reads hold the die's state: one on the die holds the die anyway, and its done
  // is taken three cycles after its issue at the earliest, by when d_rdf_wait_q no longer
  // counts it.
  reg [NE-1:0] e_rdf_q;
  reg [NDIE-1:0] rdf_mark2_q;
  wire [NDIE-1:0] rdf_ins = d_rdf_mark | rdf_mark2_q;

  // Age time base: one tick every 64 cycles
  reg [5:0] ts_pre_q;
  reg [15:0] ts_now_q;

  // ============================================================================================
  // Releases and the insertion's predecessor
  // ============================================================================================
  wire [NE-1:0] rel_dn = dn_rel ? ({{(NE - 1) {1'b0}}, 1'b1} << dn_entry) : {NE{1'b0}};
  wire [NE-1:0] rel_lv = ex_leave ? ({{(NE - 1) {1'b0}}, 1'b1} << ex_entry) : {NE{1'b0}};
  wire [NE-1:0] rel = rel_dn | rel_lv;
  // Issued this cycle: the chosen entry and a pair's partner
  wire [NE-1:0] iss_hd = ex_issue ? ({{(NE - 1) {1'b0}}, 1'b1} << ex_entry) : {NE{1'b0}};
  wire [NE-1:0] iss_e2 = ex_pair ? ({{(NE - 1) {1'b0}}, 1'b1} << ex_e2) : {NE{1'b0}};
  wire [NE-1:0] iss = iss_hd | iss_e2;
  // A read-after-read link ends at its predecessor's issue.
  wire [NE-1:0] rar_end = iss & e_succ_v_q & e_succ_rd_q;
  reg [NE-1:0] succ_release;  // successors whose predecessor leaves or is issued this cycle
  reg [NE-1:0] ins_match_live;
  reg [NE-1:0] e_rd;  // entries of kind read
  wire ins_pred_v;
  reg [EW-1:0] ins_pred_e;

  always @(*) begin
    for (i = 0; i < NE; i = i + 1) e_rd[i] = (e_kind_q[i] == OPK_READ);
  end

  always @(*) begin
    succ_release = {NE{1'b0}};
    for (i = 0; i < NE; i = i + 1) begin
      if ((rel[i] && e_succ_v_q[i]) || rar_end[i]) succ_release[e_succ_q[i]] = 1'b1;
    end
    ins_match_live = ins_match_q & e_valid_q & e_latest_q & ~rel;
    ins_pred_e = {EW{1'b0}};
    for (i = 0; i < NE; i = i + 1) begin
      if (ins_match_live[i]) ins_pred_e = i[EW-1:0];
    end
  end
  assign ins_pred_v = |ins_match_live;
  // Rule 2: a read behind a read is linked read after read; behind a read that is already issued
  // (or issued in this cycle) it does not wait at all. Re-reads never match (never latest).
  wire ins_rar = (ins_kind_q == OPK_READ) && !ins_rr_q && (|(ins_match_live & e_rd));
  wire ins_pred_gone = ins_rar && (|(ins_match_live & (e_iss_q | iss)));
  wire ins_link = ins_pred_v && !ins_pred_gone;

  // Abort: the tag's own entry (outstanding or about to be inserted) and its re-reads.
  wire [EW-1:0] abort_e = {{(EW - TAG_W) {1'b0}}, qm_abort_tag};
  // An entry released in the abort cycle has ended (its done or its leave already reports it):
  // marking it would leave the bit set for the tag's next command.
  wire abort_tag_live = qm_abort_valid && !rel[abort_e] &&
      (e_valid_q[abort_e] || ((ins_v_q || ins_upd_q) && !ins_rr_q && ins_e_q == abort_e) ||
       (qm_cmd_valid && qm_cmd_tag == qm_abort_tag));

  // Staging reports count only for a program that is still held (valid or being inserted) and
  // not released in this cycle: the late reports of a program that has left (aborted, offline)
  // must not count for the next command on its tag. A program reaches the scheduler behind at
  // most NUM_TAGS - 1 commands (two cycles each), while its first staging report follows the
  // host read of a whole codeword and its encode, so a report never precedes its acceptance.
  wire [EW-1:0] stg_e = {{(EW - TAG_W) {1'b0}}, dh_stg_tag};
  wire stg_live = dh_stg_valid && !rel[stg_e] &&
      (e_valid_q[stg_e] || ((ins_v_q || ins_upd_q) && !ins_rr_q && ins_e_q == stg_e));

  // ============================================================================================
  // Queue class of the entry written by the update stage. A read behind a program or erase of
  // its block, queued or on the die (or behind a read that waits in a write or erase queue),
  // waits in that entry's queue, not in a read queue, so that no read-queue head waits for a
  // program or erase: a queued one may wait for the re-reads queued behind that head ("Reads
  // in recovery"), and the one on the die would hold the reads behind that head, and their
  // suspend, until its end. A placed read that has been issued is not waited for (rule 2).
  // ============================================================================================
  reg ins_pl;
  reg ins_pl_cls0;
  wire [NE-1:0] ins_pl_m = ins_match_q & e_valid_q & e_latest_q & (~e_iss_q | ~e_rd);
  always @(*) begin
    ins_pl = 1'b0;
    ins_pl_cls0 = 1'b0;
    for (i = 0; i < NE; i = i + 1) begin
      if (ins_pl_m[i] && e_cls_q[i][1]) begin
        ins_pl = 1'b1;
        ins_pl_cls0 = e_cls_q[i][0];
      end
    end
  end
  assign ins_cls_upd = ((ins_kind_q == OPK_READ) && !ins_rr_q && ins_pl) ?
      {1'b1, ins_pl_cls0} : ins_cls_q;

  // ============================================================================================
  // Reads in recovery. A read command is closed once it has left without an operation, or its
  // done has come and none of its codewords is in recovery (t_rcv). A program or erase counts,
  // at its insertion, the reads of its block that are not closed and not already counted by an
  // older program or erase (which it waits for anyway); each read it counted holds a pointer to
  // it and takes itself off the count when it closes. A close is seen from registered events
  // one cycle late: the leave, the done (closed unless it left codewords in recovery) and the
  // report that ended the tag's recovery; the state of the next cycle tells whether the read is
  // closed, so a read counted in the cycle of its close event is taken off the cycle after.
  // ============================================================================================
  reg cl_lv_q;
  reg cl_dn_q;
  reg cl_rc_q;
  reg [TAG_W-1:0] cl_lv_t_q;
  reg [TAG_W-1:0] cl_dn_t_q;
  reg [TAG_W-1:0] cl_rc_t_q;

  assign e_rd_open = (e_valid_q[NUM_TAGS-1:0] & e_rd[NUM_TAGS-1:0]) | t_rcv;

  // A read that closes with a hold takes itself off its program's or erase's count.
  wire cl_lv_hit = cl_lv_q && t_rh_q[cl_lv_t_q] && !e_rd_open[cl_lv_t_q];
  wire cl_dn_hit = cl_dn_q && t_rh_q[cl_dn_t_q] && !e_rd_open[cl_dn_t_q];
  wire cl_rc_hit = cl_rc_q && t_rh_q[cl_rc_t_q] && !e_rd_open[cl_rc_t_q];
  wire [EW-1:0] cl_lv_e = t_rh_e_q[cl_lv_t_q];
  wire [EW-1:0] cl_dn_e = t_rh_e_q[cl_dn_t_q];
  wire [EW-1:0] cl_rc_e = t_rh_e_q[cl_rc_t_q];

  // The reads a program or erase in its update stage counts (re-reads and other kinds have
  // none in ins_rdm_q).
  wire [NUM_TAGS-1:0] rh_set = ins_upd_q ? (ins_rdm_q & e_rd_open & ~t_rh_q) : {NUM_TAGS{1'b0}};
  reg [RW_W-1:0] rh_n;
  always @(*) begin
    rh_n = {RW_W{1'b0}};
    for (i = 0; i < NUM_TAGS; i = i + 1) rh_n = rh_n + {{(RW_W - 1) {1'b0}}, rh_set[i]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_lv_q <= 1'b0;
      cl_dn_q <= 1'b0;
      cl_rc_q <= 1'b0;
    end else begin
      cl_lv_q <= ex_leave && (ex_entry < NT_E);
      cl_dn_q <= dn_rel && (dn_entry < NT_E);
      cl_rc_q <= rc_close;
    end
  end

  always @(posedge clk) begin
    cl_lv_t_q <= ex_entry[TAG_W-1:0];
    cl_dn_t_q <= dn_entry[TAG_W-1:0];
    cl_rc_t_q <= rc_close_tag;
  end

  // A hold is set only on a read that is not closed and cleared only on a closed one, so the
  // two never meet on one tag in a cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_rh_q <= {NUM_TAGS{1'b0}};
    end else begin
      t_rh_q <= t_rh_q | rh_set;
      if (cl_lv_hit) t_rh_q[cl_lv_t_q] <= 1'b0;
      if (cl_dn_hit) t_rh_q[cl_dn_t_q] <= 1'b0;
      if (cl_rc_hit) t_rh_q[cl_rc_t_q] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NUM_TAGS; i = i + 1) begin
      if (rh_set[i]) t_rh_e_q[i] <= ins_e_q;
    end
  end

  // A program or erase with reads counted is valid and not issued, so the update stage never
  // writes an entry that a close counts off.
  genvar gw;
  generate
    for (gw = 0; gw < NUM_TAGS; gw = gw + 1) begin : g_rw
      wire [1:0] dec = {1'b0, cl_lv_hit && (cl_lv_e == gw[EW-1:0])} +
                       {1'b0, cl_dn_hit && (cl_dn_e == gw[EW-1:0])} +
                       {1'b0, cl_rc_hit && (cl_rc_e == gw[EW-1:0])};
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          t_rw_cnt_q[gw] <= {RW_W{1'b0}};
        end else if (ins_upd_q && ins_e_q == gw[EW-1:0]) begin
          t_rw_cnt_q[gw] <= rh_n;
        end else if (dec != 2'd0) begin
          t_rw_cnt_q[gw] <= t_rw_cnt_q[gw] - {{(RW_W - 2) {1'b0}}, dec};
        end
      end
    end
  endgenerate

  // ============================================================================================
  // Entry next state: insertion update, releases, staging, abort
  // ============================================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q    <= {NE{1'b0}};
      e_predw_q    <= {NE{1'b0}};
      e_latest_q   <= {NE{1'b0}};
      e_succ_v_q   <= {NE{1'b0}};
      e_succ_rd_q  <= {NE{1'b0}};
      e_iss_q      <= {NE{1'b0}};
      e_abort_q    <= {NE{1'b0}};
      t_stg_err_q  <= {NUM_TAGS{1'b0}};
      t_stg_sinc_q <= {NUM_TAGS{1'b0}};
      r_free_q     <= {NRR{1'b1}};
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        t_stg_cnt_q[i]  <= 4'd0;
        t_stg_mask_q[i] <= 8'd0;
      end
    end else begin
      // Releases free the entry, end its block chain link and clear its per-tag records. An
      // issue ends a read-after-read link: the successor has been released, and it may leave
      // (abort) while this entry is on the die, so its entry may be reused before this done.
      for (i = 0; i < NE; i = i + 1) begin
        if (iss[i]) e_iss_q[i] <= 1'b1;
        // A requeued read is queued again (its die is busy until it is back in its queue, so
        // it is not issued in the same cycle).
        if (dn_rq && dn_entry == i[EW-1:0]) e_iss_q[i] <= 1'b0;
        if (rar_end[i]) e_succ_v_q[i] <= 1'b0;
        if (rel[i]) begin
          e_valid_q[i]  <= 1'b0;
          e_latest_q[i] <= 1'b0;
          e_succ_v_q[i] <= 1'b0;
          e_iss_q[i]    <= 1'b0;
          e_abort_q[i]  <= 1'b0;
          if (i < NUM_TAGS) begin
            t_stg_err_q[i]  <= 1'b0;
            t_stg_sinc_q[i] <= 1'b0;
            t_stg_cnt_q[i]  <= 4'd0;
            t_stg_mask_q[i] <= 8'd0;
          end else begin
            r_free_q[i-NUM_TAGS] <= 1'b1;
          end
        end
        if (succ_release[i]) e_predw_q[i] <= 1'b0;
      end
      // The picked entry is free, so it is never the one a release frees in the same cycle.
      if (acc_rr) r_free_q[rr_pick_i] <= 1'b0;
      // Insertion update
      if (ins_upd_q) begin
        e_valid_q[ins_e_q]  <= 1'b1;
        e_predw_q[ins_e_q]  <= ins_link;
        e_latest_q[ins_e_q] <= ins_blk_q;
        e_succ_v_q[ins_e_q] <= 1'b0;
        e_iss_q[ins_e_q]    <= 1'b0;
        if (ins_pred_v) e_latest_q[ins_pred_e] <= 1'b0;
        if (ins_link) begin
          e_succ_v_q[ins_pred_e]  <= 1'b1;
          e_succ_rd_q[ins_pred_e] <= ins_rar;
        end
      end
      // Staging reports
      if (stg_live) begin
        if (dh_stg_err) begin
          t_stg_err_q[dh_stg_tag]  <= 1'b1;
          t_stg_sinc_q[dh_stg_tag] <= dh_stg_sinc;
        end else begin
          t_stg_cnt_q[dh_stg_tag] <= t_stg_cnt_q[dh_stg_tag] + 4'd1;
          t_stg_mask_q[dh_stg_tag][dh_stg_cw] <= 1'b1;
        end
      end
      // Abort marks
      if (abort_tag_live) e_abort_q[abort_e] <= 1'b1;
      for (i = 0; i < NRR; i = i + 1) begin
        if (qm_abort_valid && r_tag_q[i] == qm_abort_tag && !rel[NUM_TAGS+i] &&
            (e_valid_q[NUM_TAGS+i] || ((ins_v_q || ins_upd_q) && ins_rr_q &&
                                        ins_e_q == NT_E + i[EW-1:0]))) begin
          e_abort_q[NUM_TAGS+i] <= 1'b1;
        end
      end
      // A re-read accepted in the abort cycle of its tag (the recovery controller cannot withdraw
      // a valid request) is marked too; its r_tag_q is written only at the cycle's end.
      if (qm_abort_valid && acc_rr && rc_rd_tag == qm_abort_tag) e_abort_q[rr_pick_e] <= 1'b1;
    end
  end

  // Entry payload (datapath, written at insertion or acceptance)
  always @(posedge clk) begin
    if (ins_upd_q) begin
      e_die_q[ins_e_q]  <= ins_die_q;
      e_kind_q[ins_e_q] <= ins_kind_q;
      e_row_q[ins_e_q]  <= ins_row_q;
      e_cws_q[ins_e_q]  <= ins_cws_q;
      e_cwc_q[ins_e_q]  <= ins_cwc_q;
      e_code_q[ins_e_q] <= ins_code_q;
      e_cls_q[ins_e_q]  <= ins_cls_upd;
      e_ts_q[ins_e_q]   <= ts_now_q;
    end
    if (ins_upd_q && ins_link) begin
      e_succ_q[ins_pred_e] <= ins_e_q;
    end
    if (acc_cmd) begin
      t_faddr_q[qm_cmd_tag] <= qm_cmd_faddr;
      t_fdata_q[qm_cmd_tag] <= qm_cmd_fdata;
      t_bg_q[qm_cmd_tag]    <= (qm_cmd_ring == RING_BG);
    end
    if (acc_rr) begin
      r_tag_q[rr_pick_i]  <= rc_rd_tag;
      r_ctx_q[rr_pick_i]  <= rc_rd_ctx;
      r_oset_q[rr_pick_i] <= rc_rd_oset;
      r_soft_q[rr_pick_i] <= rc_rd_soft;
    end
    if (stg_live && !dh_stg_err) begin
      t_slots_q[dh_stg_tag][dh_stg_cw*SLOT_W+:SLOT_W] <= dh_stg_slot;
    end
    for (i = 0; i < NE; i = i + 1) begin
      // An entry written by the insertion in this cycle has no age yet (its e_ts_q is written at
      // the same edge): without the first term it would inherit the previous occupant's age.
      e_aged_q[i] <= !(ins_upd_q && ins_e_q == i[EW-1:0]) &&
          ((ts_now_q - e_ts_q[i]) > cfg_age_limit);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_rrm_q <= {NUM_TAGS{1'b0}};
    end else begin
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        if (ins_upd_q && ins_e_q == i[EW-1:0]) begin
          t_rrm_q[i] <= (ins_kind_q == OPK_READ) && !ins_rr_q && d_rrf[ins_die_q];
        end else begin
          t_rrm_q[i] <= e_rd[i] && d_rrf[e_die_q[i]];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_rdf_q     <= {NE{1'b0}};
      rdf_mark2_q <= {NDIE{1'b0}};
    end else begin
      rdf_mark2_q <= d_rdf_mark;
      for (i = 0; i < NE; i = i + 1) begin
        if (rel[i]) begin
          e_rdf_q[i] <= 1'b0;
        end else if (ins_upd_q && ins_e_q == i[EW-1:0]) begin
          e_rdf_q[i] <= rdf_ins[ins_die_q] && !ins_cls_upd[1];
        end else if (d_rdf_mark[e_die_q[i]] && e_queued[i] && !e_cls_q[i][1]) begin
          e_rdf_q[i] <= 1'b1;
        end
      end
    end
  end

  // Per die, a marked read is queued: one AND-OR over the entries, registered; set while the
  // marks are written.
  reg [NDIE-1:0] rdf_wait_d;
  always @(*) begin
    rdf_wait_d = rdf_ins;
    for (i = 0; i < NE; i = i + 1) begin
      if (e_rdf_q[i] && e_queued[i]) rdf_wait_d[e_die_q[i]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) d_rdf_wait_q <= {NDIE{1'b0}};
    else d_rdf_wait_q <= rdf_wait_d;
  end

  // Time base and abort history (control state)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_pre_q <= 6'd0;
      ts_now_q <= 16'd0;
      ab_dly_q <= 3'd0;
    end else begin
      ab_dly_q <= {ab_dly_q[1:0], qm_abort_valid};
      ts_pre_q <= ts_pre_q + 6'd1;
      if (ts_pre_q == 6'd63) ts_now_q <= ts_now_q + 16'd1;
    end
  end

  // ============================================================================================
  // Flags and flattened views
  // ============================================================================================
  genvar g;
  generate
    for (g = 0; g < NE; g = g + 1) begin : g_flags
      assign e_die[g*DIE_W+:DIE_W] = e_die_q[g];
      assign e_kind[g*4+:4]        = e_kind_q[g];
      assign e_row[g*20+:20]       = e_row_q[g];
      assign e_block[g*12+:12]     = e_row_q[g][19:8];
      assign e_cws[g*3+:3]         = e_cws_q[g];
      assign e_cwc[g*4+:4]         = e_cwc_q[g];
      assign e_code[g*2+:2]        = e_code_q[g];
      assign e_succ[g*EW+:EW]      = e_succ_q[g];
      assign e_cls[g*2+:2]         = e_cls_q[g];
      if (g < NUM_TAGS) begin : g_tag
        // A program or erase waits for the reads of its block it counted to close.
        wire rw_zero = (t_rw_cnt_q[g] == {RW_W{1'b0}});
        // A first read of a die that a first read gave back waits for the die's re-reads.
        assign f_elig[g] = e_valid_q[g] && !e_predw_q[g] && rw_zero &&
                           (e_kind_q[g] != OPK_PROGRAM || t_stg_cnt_q[g] == e_cwc_q[g]) &&
                           !t_rrm_q[g];
        assign f_drain[g] = e_valid_q[g] && (e_abort_q[g] || t_stg_err_q[g]);
        // A program leaves only once its staging has settled (all codewords staged, or the
        // DMA's error report, after which the DMA has freed its slots), so that its slots are
        // freed exactly once: by the scheduler in the first case, by the DMA in the second.
        // It also leaves only then: the reads that counted it still point to its entry.
        assign f_free[g] = e_valid_q[g] && !e_predw_q[g] && rw_zero &&
                           (e_kind_q[g] != OPK_PROGRAM || t_stg_err_q[g] ||
                            t_stg_cnt_q[g] == e_cwc_q[g]);
        assign f_reset[g] = (e_kind_q[g] == OPK_RESET);
        // Not eligible only because its staging is incomplete (the pairing hold's partner)
        assign f_stg_wait[g] = e_valid_q[g] && !e_predw_q[g] && rw_zero &&
                               (e_kind_q[g] == OPK_PROGRAM) &&
                               (t_stg_cnt_q[g] != e_cwc_q[g]) && !t_stg_err_q[g] &&
                               !e_abort_q[g];
        // Waits for its predecessor's array operation (the pairing walker's waiting partner)
        assign f_pred_wait[g] = e_valid_q[g] && e_predw_q[g] && !t_stg_err_q[g] && !e_abort_q[g];
        assign t_faddr[g*8+:8] = t_faddr_q[g];
        assign t_fdata[g*32+:32] = t_fdata_q[g];
        assign t_slots[g*8*SLOT_W+:8*SLOT_W] = t_slots_q[g];
        assign t_stg_mask[g*8+:8] = t_stg_mask_q[g];
      end else begin : g_rr
        assign f_elig[g] = e_valid_q[g] && !e_predw_q[g];
        assign f_drain[g] = e_valid_q[g] && e_abort_q[g];
        assign f_free[g] = e_valid_q[g] && !e_predw_q[g];
        assign f_reset[g] = 1'b0;
        assign f_stg_wait[g] = 1'b0;
        assign f_pred_wait[g] = 1'b0;
        assign r_tag[(g-NUM_TAGS)*TAG_W+:TAG_W] = r_tag_q[g-NUM_TAGS];
        assign r_ctx[(g-NUM_TAGS)*CTX_W+:CTX_W] = r_ctx_q[g-NUM_TAGS];
        assign r_oset[(g-NUM_TAGS)*4+:4] = r_oset_q[g-NUM_TAGS];
      end
    end
  endgenerate

  assign e_valid    = e_valid_q;
  assign dn_cls     = e_cls_q[dn_entry];
  assign e_succ_rar = e_succ_v_q & e_succ_rd_q;
  assign e_succ_v   = e_succ_v_q;
  assign e_queued   = e_valid_q & ~e_iss_q;
  assign e_latest   = e_latest_q;
  assign e_abort    = e_abort_q;
  assign e_aged     = e_aged_q;
  assign t_stg_err  = t_stg_err_q;
  assign t_stg_sinc = t_stg_sinc_q;
  assign t_bg       = t_bg_q;
  assign r_soft     = r_soft_q;
  assign r_free     = r_free_q;
  assign ab_recent  = qm_abort_valid || (|ab_dly_q);

endmodule
