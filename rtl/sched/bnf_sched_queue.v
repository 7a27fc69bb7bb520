// bnf_sched_queue: the die scheduler's queues and die state (the Die scheduler page, "Rules"
// 1, 5, 6 and 9; "Reads in recovery", R8).
//
// Function: one linked-list queue per die and class (head, tail, non-empty; next pointers
//   through the entries): a push at the insertion's update stage (at the tail; a re-read at the
//   front, behind the re-reads that lead its queue), a pop at a decision (a pair's partner
//   unlinked with its head; an entry from behind the head, ex_mid, unlinked through the entry
//   before it, found by a compare of the next pointers); per die the busy bit (from an issue to
//   its done; cleared by a suspend, set by the resume or a withdrawn suspend's done, which also
//   put the held entry back), the entry on the die and the offline bit; a requeued read (done
//   ST_REQUEUE) goes back behind its queue's leading re-reads, else to the head, from a
//   one-entry register that waits for a cycle without a push or pop on that queue, and only then
//   ends the die's busy state; per die, whether a re-read of the die is queued (sd_rr_wait), and
//   the re-reads-first bit (set by a requeue, cleared once none is) that keeps the die's first
//   reads off it; decisions taken before an insertion changed a non-empty queue's head are
//   dropped.
// Latency: updates land at the end of the cycle of the push, pop, issue or done; a requeue one
//   or two cycles after its done; the re-read waiting bit one cycle after the entries change.
// Handshakes: none (rq_busy_q holds the done arbiter while a requeue waits).
`include "bnf_assert.vh"

module bnf_sched_queue #(
    parameter integer NDIE  = 32,
    parameter integer NE    = 80,
    parameter integer NTAGS = 64   // entries NTAGS .. NE - 1 are re-reads
) (
    // clock and reset
    input  wire                         clk,
    input  wire                         rst_n,
    // push: the insertion's update stage
    input  wire                         ins_upd_q,
    input  wire [     $clog2(NDIE)-1:0] ins_die_q,
    input  wire [                  1:0] ins_cls_q,
    input  wire [       $clog2(NE)-1:0] ins_e_q,
    // pop: a decision (issue or leave) on queue {ex_die, ex_cls}; a resume (the die becomes
    // busy with the held entry again) and a suspend (the die is free for reads)
    input  wire                         ex_pop,
    input  wire                         ex_issue,
    input  wire                         ex_res,
    input  wire                         sp_busy_clr,
    // a withdrawn suspend's done: die d is busy again with its held entry (s_entry)
    input  wire [             NDIE-1:0] sp_restore,
    input  wire [  NDIE*$clog2(NE)-1:0] s_entry,
    input  wire [     $clog2(NDIE)-1:0] ex_die,
    input  wire [                  1:0] ex_cls,
    input  wire [       $clog2(NE)-1:0] ex_entry,
    // a pair leaves with the pop: its partner (position 1 to 3 behind the head) is unlinked
    input  wire                         ex_unl,
    input  wire [                  1:0] ex_unl_pos,
    input  wire [       $clog2(NE)-1:0] ex_unl_e,
    input  wire [       $clog2(NE)-1:0] ex_unl_prev,
    // the popped entry is behind its queue's head (never with a pair, nor with a push to the
    // same queue); the entries' queue state for the compare that finds the entry before it
    input  wire                         ex_mid,
    input  wire [               NE-1:0] e_queued,
    input  wire [  NE*$clog2(NDIE)-1:0] e_die,
    input  wire [             NE*2-1:0] e_cls,
    // per queue: an entry left from behind the head in the cycle before, or was inserted
    // behind the head (registered)
    output reg  [           NDIE*4-1:0] q_mchg_q,
    output reg  [           NDIE*4-1:0] q_mins_q,
    // per queue: the last of the re-reads that lead it (meaningful while its head is a re-read)
    output wire [NDIE*4*$clog2(NE)-1:0] q_rlead,
    // a queue's head changed by an insertion (a re-read, a requeued read) in one of the last
    // three cycles: a decision taken from the head before it is stale (registered)
    output wire                         hins_recent,
    // an accepted done: of an entry (dn_rel), of the operation on the die (dn_busy_clr)
    input  wire                         dn_rel,
    input  wire                         dn_busy_clr,
    input  wire [     $clog2(NDIE)-1:0] dn_die,
    input  wire                         dn_offline,
    input  wire                         dn_online,
    // a requeue done (dn_rq; dn_rq_busy: the die's entry, not a pair's partner) of entry
    // dn_entry, whose queue class is dn_cls
    input  wire                         dn_rq,
    input  wire                         dn_rq_busy,
    input  wire [       $clog2(NE)-1:0] dn_entry,
    input  wire [                  1:0] dn_cls,
    output reg                          rq_busy_q,
    // queues (q = die * 4 + class) and dies
    output reg  [           NDIE*4-1:0] q_ne_q,
    output reg  [NDIE*4*$clog2(NE)-1:0] q_head_q,
    output wire [NDIE*4*$clog2(NE)-1:0] q_tail,
    output wire [    NE*$clog2(NE)-1:0] e_next,
    output reg  [             NDIE-1:0] d_busy_q,
    output reg  [             NDIE-1:0] d_offline_q,
    output wire [  NDIE*$clog2(NE)-1:0] d_entry,
    // per die: a re-read of the die is queued; the die's first reads wait for its re-reads
    // (both registered)
    output reg  [             NDIE-1:0] d_rrq_q,
    output reg  [             NDIE-1:0] d_rrf_q
);

  localparam integer EW = $clog2(NE);
  localparam integer NQ = NDIE * 4;
  localparam integer QW = $clog2(NQ);
  localparam integer DW = $clog2(NDIE);
  localparam [EW-1:0] NT_E = NTAGS[EW-1:0];

  `BNF_ELAB_CHECK(g_chk_dies, NDIE >= 2 && (NDIE & (NDIE - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_ntags, NTAGS >= 1 && NTAGS < NE)

  reg [NQ*EW-1:0] q_tail_q;
  reg [EW-1:0] e_next_q[0:NE-1];

  wire [QW-1:0] push_q = {ins_die_q, ins_cls_q};
  wire [QW-1:0] ex_q = {ex_die, ex_cls};

  // ============================================================================================
  // The entry before a popped entry that is not its queue's head: the queued entry of the same
  // die and class, other than the queue's tail (whose next pointer is stale), that points to
  // it. Entries that are not queued, and tails, hold stale pointers; a queued entry that is not
  // its queue's tail points to the next entry of its own queue, so exactly one matches.
  // ============================================================================================
  wire mid = ex_pop && ex_mid;
  reg [NE-1:0] mid_hit;
  reg [EW-1:0] mid_prev;
  integer ei;
  always @(*) begin
    mid_prev = {EW{1'b0}};
    for (ei = 0; ei < NE; ei = ei + 1) begin
      mid_hit[ei] = e_queued[ei] && (e_die[ei*DW+:DW] == ex_die) && (e_cls[ei*2+:2] == ex_cls) &&
          (ei[EW-1:0] != q_tail_q[ex_q*EW+:EW]) && (ei[EW-1:0] != ex_entry) &&
          (e_next_q[ei] == ex_entry);
      if (mid_hit[ei]) mid_prev = mid_prev | ei[EW-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) q_mchg_q <= {NQ{1'b0}};
    else q_mchg_q <= mid ? ({{(NQ - 1) {1'b0}}, 1'b1} << ex_q) : {NQ{1'b0}};
  end

  // ============================================================================================
  // Leading re-reads. A re-read goes to the front of its read queue, behind the re-reads that
  // already lead it: a first read refused its slots gives its die back for the re-reads of its
  // die, so they must reach the die before any first read of their queue. The re-reads of a
  // queue therefore always form its front (a queue holds leading re-reads exactly when its head
  // is a re-read), and rl_e_q names the last of them. Re-reads leave only from the head (issue
  // or leave), so only a push changes the last one.
  // ============================================================================================
  reg [EW-1:0] rl_e_q[0:NQ-1];
  wire push_rr = ins_e_q >= NT_E;
  wire fpush = ins_upd_q && push_rr;  // a front push (never with a pair or a pop from behind)
  wire [EW-1:0] p_head = q_head_q[push_q*EW+:EW];
  wire [EW-1:0] p_tail = q_tail_q[push_q*EW+:EW];
  wire [EW-1:0] p_rl = rl_e_q[push_q];
  wire p_pop = ex_pop && !ex_mid && (ex_q == push_q);
  // the push queue keeps leading re-reads after this cycle's pop, and is not empty after it
  wire p_grp = q_ne_q[push_q] && (p_head >= NT_E) && !(p_pop && p_rl == p_head);
  wire p_ne = q_ne_q[push_q] && !(p_pop && p_head == p_tail);

  always @(posedge clk) begin
    if (fpush) rl_e_q[push_q] <= ins_e_q;
  end

  genvar gl;
  generate
    for (gl = 0; gl < NQ; gl = gl + 1) begin : g_rlead
      assign q_rlead[gl*EW+:EW] = rl_e_q[gl];
    end
  endgenerate

  // ============================================================================================
  // Requeue register: a read that gave its die back returns to its queue's head in the first
  // cycle without an insertion or a pop on that queue (insertions come every other cycle at
  // most; a pop of its queue can only be a leave, the die being busy). The done arbiter takes
  // no done while the register is full, so one requeue waits at a time; the die stays busy
  // until the read is back, so nothing behind it is issued first. When the queue is led by
  // re-reads, the read goes behind the last of them: the re-reads it gave its die back for go
  // first.
  // ============================================================================================
  reg [QW-1:0] rq_qi_q;
  reg [EW-1:0] rq_e_q;
  reg rq_clr_q;  // the head of a pair (or a single read): ends the die's busy state
  wire rq_apply = rq_busy_q && !(ins_upd_q && push_q == rq_qi_q) && !(ex_pop && ex_q == rq_qi_q);
  wire [DW-1:0] rq_die = rq_qi_q[QW-1:2];
  wire [EW-1:0] rq_head = q_head_q[rq_qi_q*EW+:EW];
  wire [EW-1:0] rq_rl = rl_e_q[rq_qi_q];
  wire rq_behind = q_ne_q[rq_qi_q] && (rq_head >= NT_E);  // behind leading re-reads

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_busy_q <= 1'b0;
      rq_clr_q  <= 1'b0;
    end else if (dn_rq) begin
      rq_busy_q <= 1'b1;
      rq_clr_q  <= dn_rq_busy;
    end else if (rq_apply) begin
      rq_busy_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dn_rq) begin
      rq_qi_q <= {dn_die, dn_cls};
      rq_e_q  <= dn_entry;
    end
  end

  // An insertion at the head of a queue that is not empty (a re-read in front of a first read
  // head, a requeued read): the arbitration stages may hold a decision taken from the old head
  // for three cycles (candidate, channel, channel choice), which is dropped (as after an abort)
  // so that a pop never takes the new head for the entry that was decided.
  reg [2:0] hins_dly_q;
  wire hins = (fpush && !p_grp && q_ne_q[push_q]) || (rq_apply && !rq_behind && q_ne_q[rq_qi_q]);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hins_dly_q <= 3'd0;
    else hins_dly_q <= {hins_dly_q[1:0], hins};
  end
  assign hins_recent = |hins_dly_q;

  // An entry inserted behind a queue's head (a re-read behind leading re-reads, a requeued read
  // behind them): the window behind the head has changed although the head has not.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_mins_q <= {NQ{1'b0}};
    end else begin
      q_mins_q <= ((fpush && p_grp) ? ({{(NQ - 1) {1'b0}}, 1'b1} << push_q) : {NQ{1'b0}}) |
          ((rq_apply && rq_behind) ? ({{(NQ - 1) {1'b0}}, 1'b1} << rq_qi_q) : {NQ{1'b0}});
    end
  end

  // ============================================================================================
  // Queues: push at insertion (tail; a re-read at the front), pop at a decision (head); both
  // may hit one queue
  // ============================================================================================
  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_queue
      wire pop = ex_pop && !ex_mid && (ex_q == gq[QW-1:0]);
      wire mpop = mid && (ex_q == gq[QW-1:0]);
      wire push = ins_upd_q && (push_q == gq[QW-1:0]);
      // A partner unlinked with the pop (never with a push to the same queue): right behind
      // the head, the head moves past both; further back, a partner at the tail makes the
      // entry before it the tail.
      wire unl = pop && ex_unl;
      wire unl_tail = unl && (ex_unl_e == q_tail_q[gq*EW+:EW]);
      // A requeue never meets a push or a pop of its queue (rq_apply).
      wire rq = rq_apply && (rq_qi_q == gq[QW-1:0]);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          q_ne_q[gq]          <= 1'b0;
          q_head_q[gq*EW+:EW] <= {EW{1'b0}};
          q_tail_q[gq*EW+:EW] <= {EW{1'b0}};
        end else if (rq) begin
          // At the head, or behind the leading re-reads (the new tail if the last of them was).
          if (!rq_behind) q_head_q[gq*EW+:EW] <= rq_e_q;
          if (!q_ne_q[gq] || (rq_behind && rq_rl == q_tail_q[gq*EW+:EW]))
            q_tail_q[gq*EW+:EW] <= rq_e_q;
          q_ne_q[gq] <= 1'b1;
        end else if (mpop) begin
          // From behind the head: the head stays; a tail that leaves gives its place to the
          // entry before it.
          if (ex_entry == q_tail_q[gq*EW+:EW]) q_tail_q[gq*EW+:EW] <= mid_prev;
        end else if (push && push_rr) begin
          // A re-read, with or without a pop of the head: behind the leading re-reads that
          // remain, else at the head.
          if (p_grp) begin
            if (pop) q_head_q[gq*EW+:EW] <= e_next_q[q_head_q[gq*EW+:EW]];
            if (p_rl == q_tail_q[gq*EW+:EW]) q_tail_q[gq*EW+:EW] <= ins_e_q;
          end else begin
            q_head_q[gq*EW+:EW] <= ins_e_q;
            if (!p_ne) q_tail_q[gq*EW+:EW] <= ins_e_q;
          end
          q_ne_q[gq] <= 1'b1;
        end else if (pop && push) begin
          // Pop and push together: the new entry becomes the head if it was the only one.
          if (q_head_q[gq*EW+:EW] == q_tail_q[gq*EW+:EW]) q_head_q[gq*EW+:EW] <= ins_e_q;
          else q_head_q[gq*EW+:EW] <= e_next_q[q_head_q[gq*EW+:EW]];
          q_tail_q[gq*EW+:EW] <= ins_e_q;
          q_ne_q[gq] <= 1'b1;
        end else if (unl && ex_unl_pos == 2'd1) begin
          if (unl_tail) q_ne_q[gq] <= 1'b0;
          else q_head_q[gq*EW+:EW] <= e_next_q[ex_unl_e];
        end else if (pop) begin
          if (q_head_q[gq*EW+:EW] == q_tail_q[gq*EW+:EW]) q_ne_q[gq] <= 1'b0;
          else q_head_q[gq*EW+:EW] <= e_next_q[q_head_q[gq*EW+:EW]];
          if (unl_tail) q_tail_q[gq*EW+:EW] <= ex_unl_prev;
        end else if (push) begin
          if (!q_ne_q[gq]) q_head_q[gq*EW+:EW] <= ins_e_q;
          q_tail_q[gq*EW+:EW] <= ins_e_q;
          q_ne_q[gq] <= 1'b1;
        end
      end
    end
  endgenerate

  // Link pointers (datapath)
  always @(posedge clk) begin
    // A first read or other command: behind the old tail.
    if (ins_upd_q && !push_rr && q_ne_q[push_q]) begin
      e_next_q[p_tail] <= ins_e_q;
    end
    // A re-read: behind the last leading re-read, or in front of the head after the pop.
    if (fpush && p_grp) begin
      e_next_q[ins_e_q] <= e_next_q[p_rl];
      e_next_q[p_rl] <= ins_e_q;
    end else if (fpush && p_ne) begin
      e_next_q[ins_e_q] <= p_pop ? e_next_q[p_head] : p_head;
    end
    if (ex_pop && ex_unl && ex_unl_pos != 2'd1) begin
      e_next_q[ex_unl_prev] <= e_next_q[ex_unl_e];
    end
    if (mid) begin
      e_next_q[mid_prev] <= e_next_q[ex_entry];
    end
    // A requeued read: in front of the head, or behind the last leading re-read.
    if (rq_apply && rq_behind) begin
      e_next_q[rq_e_q] <= e_next_q[rq_rl];
      e_next_q[rq_rl]  <= rq_e_q;
    end else if (rq_apply) begin
      e_next_q[rq_e_q] <= rq_head;
    end
  end

  genvar ge;
  generate
    for (ge = 0; ge < NE; ge = ge + 1) begin : g_next
      assign e_next[ge*EW+:EW] = e_next_q[ge];
    end
  endgenerate

  assign q_tail = q_tail_q;

  // ============================================================================================
  // Dies: busy from an issue to its done; offline from a done with the offline flag. A suspend
  // frees the die for reads; a resume, or the done of a withdrawn suspend (no read issued in
  // between: the die takes nothing while the suspend's done is due), makes it busy again with
  // its held entry. The restore never meets an issue, resume or suspend of its die: those need
  // a candidate or request of the die, which the suspend's pending done blocks.
  // ============================================================================================
  integer di;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_busy_q    <= {NDIE{1'b0}};
      d_offline_q <= {NDIE{1'b0}};
    end else begin
      if (dn_busy_clr) d_busy_q[dn_die] <= 1'b0;
      if (dn_rel) begin
        if (dn_offline) d_offline_q[dn_die] <= 1'b1;
        else if (dn_online) d_offline_q[dn_die] <= 1'b0;
      end
      if (sp_busy_clr) d_busy_q[ex_die] <= 1'b0;
      if (rq_apply && rq_clr_q) d_busy_q[rq_die] <= 1'b0;
      for (di = 0; di < NDIE; di = di + 1) begin
        if (sp_restore[di]) d_busy_q[di] <= 1'b1;
      end
      if (ex_issue || ex_res) d_busy_q[ex_die] <= 1'b1;
    end
  end

  // Re-reads waiting per die: a queued re-read entry of the die (re-reads are queued only in
  // the die's read queues, at their fronts). The sequencer lets a first read of the die that is
  // refused its slots give the die back while it is set; the requeue of such a read sets the
  // die's re-reads-first bit, which keeps every first read of the die off it until none of the
  // die's re-reads is queued any more (the die's queued re-reads lead its read queues and are
  // eligible, so they are issued first; the bit only keeps a first read that rule 5 would put
  // ahead of them, an aged one placed in a write or erase queue, from taking the die again).
  reg [NDIE-1:0] rrq_d;
  integer ri;
  always @(*) begin
    rrq_d = {NDIE{1'b0}};
    for (ri = NTAGS; ri < NE; ri = ri + 1) begin
      if (e_queued[ri]) rrq_d[e_die[ri*DW+:DW]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_rrq_q <= {NDIE{1'b0}};
      d_rrf_q <= {NDIE{1'b0}};
    end else begin
      d_rrq_q <= rrq_d;
      d_rrf_q <= d_rrf_q & d_rrq_q;
      // The sequencer gives a die back only while a re-read of the die is queued; one that has
      // left meanwhile (aborted) sets nothing.
      if (dn_rq && d_rrq_q[dn_die]) d_rrf_q[dn_die] <= 1'b1;
    end
  end

  // The entry on each die (datapath): the issued or resumed entry, or the held entry back
  genvar gd;
  generate
    for (gd = 0; gd < NDIE; gd = gd + 1) begin : g_die
      reg [EW-1:0] d_entry_q;
      always @(posedge clk) begin
        if ((ex_issue || ex_res) && (ex_die == gd[DW-1:0])) d_entry_q <= ex_entry;
        else if (sp_restore[gd]) d_entry_q <= s_entry[gd*EW+:EW];
      end
      assign d_entry[gd*EW+:EW] = d_entry_q;
    end
  endgenerate

endmodule
