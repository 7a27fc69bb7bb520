// bnf_sched_model: ordering model of the die scheduler (Die scheduler page, "Entries",
// "Classes", "Rules", "Pipeline and timing"; Interfaces page, die scheduler ports).
//
// Fed with every transfer the scheduler takes part in, one cycle at a time: commands, re-reads,
// staging reports, aborts and sequencer dones (the events of the rising edge that ends the
// cycle), each new die operation (seen on sd_op_* during the cycle) and every done and drop
// report. It keeps the page's entries, per-die class queues, same-block chains, staging counts,
// busy and offline dies, and from them predicts, for every die and cycle, the rule 5 candidate,
// and the reports that rules 7 and 9 produce. A die operation must be the candidate its die had
// in one of the last WIN cycles (the pipeline of the page lets a decision use state that old)
// and must still be the head of its queue (a stale candidate is never issued). Same-block
// predecessors (rules 2 and 3): a read behind a read of its block waits only for that read's
// issue (none at all when it is already on the die); every other successor waits for its
// predecessor's done or leave. State that the
// model cannot observe (a head that leaves without an operation is only seen by its report;
// the age of an entry is counted in 64-cycle units from an unknown phase) makes a flag
// uncertain, and the candidate is then any of the outcomes the uncertain flags allow.
// Suspend and resume (Die scheduler page, "Extensions"; Channel sequencer page, "Suspend and
// resume"), checked when sp_on is set: an OPK_SUSPEND only with cfg_susp_en, for a die busy
// with a program or erase not suspended before, while a read is queued for it; reads go to
// the die only between the suspend and the resume, at most cfg_susp_reads of them and one at
// a time, each the head of its queue (host before background); a suspend that the sequencer
// withdrew (done status ABORTED) leaves the operation on the die, unsuspended, and is not its one
// suspend; a read aborted before it could be an eligible queue head is no waiting read (S1);
// a resume only after a
// suspend that held the operation (susp_done = 0), due within SP_LAT cycles once the read
// count or the time limit is reached and no read is on the die (an earlier resume is allowed);
// none after a crossing (susp_done = 1); after the
// resume, no read before the operation's done (after a crossing, reads may run before it). A
// die busy with an unsuspended program or
// erase while an eligible read waits must get its suspend within SP_LAT cycles. Once a program
// or erase that was suspended has ended, the die's programs and erases do not age (rule 5)
// while a read of its host-read or background-read queues accepted up to that end is still
// queued (S9); reads accepted in the cycles after the end may or may not be counted.
// Reads in recovery (Die scheduler page, "Reads in recovery"): a read command with a done of
// status OK keeps its codewords in recovery until their rc_cw_* reports; a program or erase is
// eligible (and leaves) only once every older read command of its block has closed, and none is
// issued while one is in recovery; a read behind a program or erase of its block, queued or on
// the die (or behind a read placed behind one and not yet issued), is placed in that entry's
// queue. Whether the unit saw a leaving predecessor (or the done of one on the die) at the
// read's update stage is known only from the report: when it comes too late to tell, the read
// is kept in both queues as uncertain (dual).
// The encodings (OPK_*, ST_*, RING_*, OSET_DEFAULT) come from the including package.
class bnf_sched_model;

  // Scheduling classes (Die scheduler page, "Classes")
  localparam int C_HRD = 0;
  localparam int C_BRD = 1;
  localparam int C_WR = 2;
  localparam int C_ER = 3;
  localparam int NCLS = 4;
  // Pipeline allowances (Die scheduler page, "Pipeline and timing"): three registered
  // arbitration stages and the operation register; a state change of the last RACE cycles may
  // be missed by a decision, and a decision uses state of the last WIN cycles.
  localparam int WIN = 10;
  localparam int RACE = 5;
  localparam int HIST = 16;
  // an accepted command or re-read is in the unit's queue two cycles later (insertion takes a
  // compare and an update stage)
  localparam int INS_LAT = 3;
  // a read's close (done, leave report, last codeword report) reaches its program's or erase's
  // eligibility within this many cycles (registered close event, count, flag; one more for a
  // registered done input)
  localparam int CLOSE_LAT = 4;
  // cycles after an abort broadcast in which the unit may drop its decisions (rule 8)
  localparam int ABORT_GAP = 10;
  localparam int MAX_DIE = 32;
  localparam int MAX_E = 160;
  // eligibility and age: definitely not, uncertain, definitely
  localparam int NO = 0;
  localparam int MAYBE = 1;
  localparam int YES = 2;

  typedef struct {
    bit            valid;
    bit            is_rr;
    bit            on_die;
    int            die;
    int            cls;
    int            kind;
    bit [19:0]     row;
    int            cws;
    int            cwc;
    int            code;
    bit [7:0]      faddr;
    bit [31:0]     fdata;
    int            tag;
    int            ctx;
    int            oset;
    bit            is_soft;
    longint        t_ins;
    longint        t_req;       // cycle of its last requeue (-1: never requeued)
    bit            blk;
    bit            latest;
    int            pred;        // predecessor entry (rule 2), -1 when none or released (rule 3)
    bit            rar;         // read behind a read: released at the predecessor's issue
    int            stg_cnt;
    bit            stg_err;
    bit [7:0]      stg_seen;
    bit [7:0][7:0] slot;
    bit [7:0]      freed;       // codewords whose slot came back on sd_free_*
    bit            aborted;
    bit            abort_late;  // aborted while it was already leaving for another reason
    longint        t_abort;
    longint        seq;         // submission number
    int            leave_wait;  // cycles at its queue head, free to leave, with outputs drained
    bit            ghost;       // may have left its offline die before the die came back
    int            ncls;        // class of its kind and ring (cls differs for a placed read)
    int            ppred;       // the predecessor a placed read was placed behind
    bit            dual;        // placed or not is uncertain: in both queues
    bit            requeued;    // a read that gave its die back and is queued again
    bit            ab_die;      // aborted while on the die (the unit marks it, rule 8)
    bit            dep_lv;      // a dependency entry in a cycle in which it was free to leave
    longint        t_free;      // first cycle in which it had to leave (rule 7; -1: never)
    int            rf;          // S9: queued for its die when a suspended operation ended (NO,
                                // MAYBE, YES)
    bit            sp_hd;       // S1: a read that may have been an eligible head of its read
                                // queue before it was aborted (a waiting read for a suspend)
  } ent_t;

  typedef struct {
    int        tag;
    int        status;
    bit [31:0] data;
  } rep_t;

  // Configuration of the unit
  int num_ch;
  int dies_per_ch;
  int num_tags;
  int nrr;
  int ndie;
  int n_rr_pool;

  // State
  longint now;
  longint seq_next;
  ent_t e[MAX_E];
  int q[MAX_DIE*NCLS][$];
  bit busy[MAX_DIE];
  bit offline[MAX_DIE];
  int d_entry[MAX_DIE];
  // Reads in recovery, R8: a first read of the die gave it back; the die's first reads wait
  // for its queued re-reads
  bit rrf[MAX_DIE];
  longint t_off[MAX_DIE];  // cycle the die went offline
  bit tag_bg[256];
  // read commands of each tag: die, block, submission number, codewords in recovery, close time
  int rd_die[256];
  int rd_blk[256];
  longint rd_seq[256];
  bit rd_live[256];  // a read command of the tag is submitted and not closed
  int rd_rcv[256];
  longint rd_close_t[256];
  rep_t exp_done[$];
  int exp_drop[$];
  int exp_free[$];  // slots of programs that have left, still to be freed
  int age_limit;
  longint last_abort_t;  // cycle of the last abort broadcast

  // Decision history
  int cand_h[HIST][MAX_DIE][$];
  longint cand_t[HIST];
  bit [63:0] ctx_h[HIST];
  bit en_h[HIST];
  bit def_ready[MAX_DIE];
  longint ready_since[MAX_DIE];
  int waits[MAX_DIE];
  int ch_idle[MAX_DIE];
  int n_elig_cls[MAX_DIE];

  // Errors: the first one with its cycle, and a count
  int n_err;
  string first_err;
  bit check_block_order;
  bit trace;  // print every event

  // Statistics (a test uses them to show that it exercised what it claims)
  int n_ops;
  int n_ops_cls[NCLS];
  int n_rr_ops;
  int n_soft_ops;
  int n_leave_abort;
  int n_leave_stg;
  int n_leave_offline;
  int n_drop_done;
  int n_drop_leave;
  int n_pred;
  int n_pred_released;
  int n_rar_issue;  // reads released by their predecessor read's issue (rule 3)
  int n_rar_ins;  // reads inserted behind a read already on the die (no wait, rule 2)
  int n_leave_early;  // leaves while an older command of the block was still on the die
  int max_chain;
  int n_contended;
  int n_aged_win;
  longint max_wait[NCLS];
  int max_waits;
  int n_multi_ready;  // cycles in which two dies of a channel could both be picked
  int max_rr_live;  // re-read entries in use, leaving ones not counted
  int max_rr_used;  // re-read entries held by the model, leaving ones counted
  int n_stale_stg;
  int n_abort_race;
  int n_free;
  int n_online;  // dies brought back by a die reset
  int n_placed;  // reads placed in the queue of a program or erase
  int n_dual;  // of them, uncertain
  int n_cw_rep;  // codeword reports
  int n_rcv_hold;  // programs and erases issued after waiting for a read in recovery
  int n_requeue;  // first reads that gave their die back and were requeued
  int n_dep_mid;  // dependency entries issued from behind their queue's head
  int n_dep_pass;  // dependency entries issued while an eligible other write or erase head waited
  int n_dep_ops;  // programs and erases issued as dependency entries
  longint dep_stg_t[MAX_DIE];  // last cycle with a dependency program of the die staging
  bit rcv_seen[256];  // the tag's program or erase waited for a read in recovery

  function new(int num_ch, int dies_per_ch, int num_tags);
    this.num_ch       = num_ch;
    this.dies_per_ch  = dies_per_ch;
    this.num_tags     = num_tags;
    this.nrr          = (num_tags / 4 > 2) ? num_tags / 4 : 2;
    this.ndie         = num_ch * dies_per_ch;
    this.n_rr_pool    = 2 * nrr + 8;
    check_block_order = 1'b1;
    trace             = 1'b0;
    n_err             = 0;
    first_err         = "";
    clear_stats();
    reset();
  endfunction

  function void clear_stats();
    n_ops = 0;
    n_rr_ops = 0;
    n_soft_ops = 0;
    n_leave_abort = 0;
    n_leave_stg = 0;
    n_leave_offline = 0;
    n_drop_done = 0;
    n_drop_leave = 0;
    n_pred = 0;
    n_pred_released = 0;
    n_rar_issue = 0;
    n_rar_ins = 0;
    n_leave_early = 0;
    max_chain = 0;
    n_contended = 0;
    n_aged_win = 0;
    max_waits = 0;
    n_multi_ready = 0;
    max_rr_live = 0;
    max_rr_used = 0;
    n_stale_stg = 0;
    n_abort_race = 0;
    n_free = 0;
    n_online = 0;
    n_placed = 0;
    n_dual = 0;
    n_cw_rep = 0;
    n_rcv_hold = 0;
    n_requeue = 0;
    n_dep_mid = 0;
    n_dep_pass = 0;
    n_dep_ops = 0;
    for (int c = 0; c < NCLS; c++) begin
      n_ops_cls[c] = 0;
      max_wait[c]  = 0;
    end
  endfunction

  // Reset of the unit: every entry, queue, die state and expected report is gone.
  function void reset();
    sp_reset();
    for (int x = 0; x < MAX_E; x++) e[x].valid = 1'b0;
    for (int k = 0; k < MAX_DIE * NCLS; k++) q[k].delete();
    for (int d = 0; d < MAX_DIE; d++) begin
      busy[d] = 1'b0;
      dep_seen_t[d] = -1;
      dep_stg_t[d] = -1;
      offline[d] = 1'b0;
      rrf[d] = 1'b0;
      t_off[d] = -1;
      d_entry[d] = -1;
      def_ready[d] = 1'b0;
      ready_since[d] = -1;
      waits[d] = 0;
      ch_idle[d] = 0;
      n_elig_cls[d] = 0;
    end
    for (int h = 0; h < HIST; h++) begin
      cand_t[h] = -1;
      ctx_h[h]  = '1;
      en_h[h]   = 1'b0;
      for (int d = 0; d < MAX_DIE; d++) cand_h[h][d].delete();
    end
    exp_done.delete();
    exp_drop.delete();
    exp_free.delete();
    seq_next = 0;
    last_abort_t = -100;
    for (int t = 0; t < 256; t++) begin
      rd_live[t] = 1'b0;
      rd_rcv[t] = 0;
      rd_close_t[t] = -1;
      rcv_seen[t] = 1'b0;
    end
  endfunction

  function void tr(string msg);
    if (trace) $display("[%0d] %s", now, msg);
  endfunction

  function void fail(string rule, string msg);
    string m;
    m = $sformatf("cycle %0d: %s: %s", now, rule, msg);
    if (n_err == 0) first_err = m;
    n_err++;
    $display("sched model error: %s", m);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Entry predicates
  // ------------------------------------------------------------------------------------------
  function int qidx(int die, int cls);
    return die * NCLS + cls;
  endfunction

  // Rule 7: an entry that leaves its queue without an operation once it is at the head.
  function bit must_leave(int x);
    return e[x].valid && !e[x].on_die &&
        (e[x].aborted || (!e[x].is_rr && e[x].stg_err) || (offline[e[x].die] && !is_reset(x)));
  endfunction

  // Rules 7 and 9: a die reset is issued on an offline die (its done with OK brings it back).
  function bit is_reset(int x);
    return !e[x].is_rr && e[x].kind == OPK_RESET;
  endfunction

  // An entry that may already be gone without a report seen yet: leaving, or a ghost.
  function bit maybe_gone(int x);
    return (must_leave(x) && leave3(x) != NO) || (e[x].valid && !e[x].on_die && e[x].ghost);
  endfunction

  // Rule 7: a leaving entry leaves once its predecessor-wait bit is clear: YES when it is, MAYBE
  // when its predecessor is itself a leaving entry that may have left (the model sees a leave
  // only by its report), NO while the predecessor's array operation is pending.
  function int leave3(int x);
    int p;
    int n;
    // a program leaves only once its staging has settled (every codeword staged, or the error)
    if (!e[x].is_rr && e[x].kind == OPK_PROGRAM && !e[x].stg_err && e[x].stg_cnt != e[x].cwc) begin
      return NO;
    end
    // a program or erase leaves only once the reads it waits for have closed (rule 7, R6)
    if (reads3(x) == NO) return NO;
    p = e[x].pred;
    n = 0;
    while (p >= 0 && n < MAX_E) begin
      if (e[p].ghost && !e[p].on_die) return MAYBE;
      if (!must_leave(p)) return NO;
      p = e[p].pred;
      n++;
    end
    return (e[x].pred < 0 && reads3(x) == YES) ? YES : MAYBE;
  endfunction

  // Reads in recovery (R1, R2): for a program or erase, whether every older read command of
  // its block has closed: NO while one is queued, on the die or in recovery; MAYBE while one may
  // have left unseen or closed within CLOSE_LAT cycles.
  function int reads3(int x);
    int r;
    r = YES;
    if (e[x].is_rr || (e[x].kind != OPK_PROGRAM && e[x].kind != OPK_ERASE)) return YES;
    for (int y = 0; y < num_tags; y++) begin
      if (y == x || rd_die[y] != e[x].die || rd_blk[y] != int'(e[x].row[19:8]) ||
          rd_seq[y] > e[x].seq)
        continue;
      if (rd_live[y]) begin
        if (rd_rcv[y] > 0 || !e[y].valid || !maybe_gone(y)) return NO;
        r = MAYBE;
      end else if (rd_close_t[y] >= 0 && now - rd_close_t[y] <= CLOSE_LAT) begin
        r = MAYBE;
      end
    end
    return r;
  endfunction

  // A read command of tag x has closed (R1).
  function void rd_closed(int x);
    if (!rd_live[x]) return;
    rd_live[x] = 1'b0;
    rd_rcv[x] = 0;
    rd_close_t[x] = now;
  endfunction

  // Rule 3 (entry not leaving): predecessor released, for a program every codeword staged, and
  // for a program or erase the older reads of its block closed.
  function int elig3(int x);
    int rw;
    if (must_leave(x)) return NO;
    // R8: a first read of a die given back for its re-reads waits for them (the mask follows
    // the queued re-reads a cycle or two late, so an uncertain set of them leaves it open)
    if (!e[x].is_rr && e[x].kind == OPK_READ && rrf[e[x].die]) begin
      rw = rr_queued3(e[x].die);
      if (rw == YES) return NO;
      if (rw == MAYBE) return (elig_base3(x) == NO) ? NO : MAYBE;
    end
    return elig_base3(x);
  endfunction

  // A re-read, or an entry that may have left: a requeued read goes behind these.
  function bit rr_or_gone(int y);
    return e[y].is_rr || maybe_gone(y);
  endfunction

  // Whether a re-read of die d is queued: YES for one that is in the unit's queue for sure,
  // MAYBE for one just accepted (not yet inserted) or one that may have left unseen.
  function int rr_queued3(int d);
    int r;
    r = NO;
    for (int y = num_tags; y < num_tags + n_rr_pool; y++) begin
      if (e[y].valid && !e[y].on_die && e[y].die == d) begin
        if (maybe_gone(y) || now - e[y].t_ins < INS_LAT) r = MAYBE;
        else return YES;
      end
    end
    return r;
  endfunction

  // Rule 3 without the R8 mask
  function int elig_base3(int x);
    int p;
    int rc;
    if (must_leave(x)) return NO;
    if (!e[x].is_rr && e[x].kind == OPK_PROGRAM && e[x].stg_cnt != e[x].cwc) return NO;
    rc = reads3(x);
    if (rc == NO) return NO;
    if (rc == MAYBE) return (e[x].pred < 0 || maybe_gone(e[x].pred)) ? MAYBE : NO;
    p = e[x].pred;
    if (p < 0) return YES;
    // A predecessor that leaves without an operation releases it once it has left.
    if (maybe_gone(p)) return MAYBE;
    return NO;
  endfunction

  // Age of a queue head (rule 5): older than age_limit units of 64 cycles since its acceptance.
  function int age3(int x);
    longint a;
    a = now - e[x].t_ins;
    if (a >= 64 * (longint'(age_limit) + 1) + 16) return YES;
    if (a <= 64 * (longint'(age_limit) - 1)) return NO;
    return MAYBE;
  endfunction

  function bit die_has_leave(int d);
    for (int c = 0; c < NCLS; c++) begin
      foreach (q[qidx(d, c)][k]) begin if (maybe_gone(q[qidx(d, c)][k])) return 1'b1;
          end
    end
    return 1'b0;
  endfunction

  // Rule 5 with fixed flags; rr: the class's head is a re-read (a re-read heading the
  // background-read queue goes before a first read heading the host-read queue); ord: the
  // acceptance order of the class's head (smaller: accepted earlier). With an aged head of
  // C_BRD, C_WR or C_ER the candidate is the oldest aged head, an aged C_HRD head taking part
  // unless the re-read exception puts it behind the C_BRD head; without one, the class order.
  function int pick5(bit el[NCLS], bit ag[NCLS], bit rr[NCLS], longint ord[NCLS]);
    bit hrd_behind;
    int best;
    hrd_behind = el[C_HRD] && el[C_BRD] && rr[C_BRD] && !rr[C_HRD];
    best = -1;
    for (int c = 0; c < NCLS; c++) begin
      if (!el[c] || !ag[c] || (c == C_HRD && hrd_behind)) continue;
      if (best < 0 || ord[c] < ord[best]) best = c;
    end
    if (best >= 0) return best;
    if (hrd_behind) return C_BRD;
    for (int c = 0; c < NCLS; c++) begin
      if (el[c]) return c;
    end
    return -1;
  endfunction

  // Reads behind a program or erase of their block (Die scheduler page, "Reads behind a program
  // or erase of their block"): a dependency entry is a queued tag entry of a write or erase
  // queue that is a placed read, or whose same-block successor is a dependency entry. NO, MAYBE
  // (a dual placement; or the unit's marks may not have followed yet: they are set one link
  // per cycle from the placed read's insertion or requeue, D1, and clear with its leave) or YES.
  function int dep_of(int x, int depth = 0);
    int r;
    if (x < 0 || x >= num_tags || !e[x].valid || e[x].on_die || e[x].is_rr) return NO;
    if (e[x].cls != C_WR && e[x].cls != C_ER) return NO;
    if (depth > MAX_E) return NO;
    if (e[x].kind == OPK_READ) begin
      bit late;
      late = now - e[x].t_ins <= DEP_LAT || (e[x].t_req >= 0 && now - e[x].t_req <= DEP_LAT);
      if (e[x].dual || late || maybe_gone(x)) return MAYBE;
      return YES;
    end
    r = NO;
    for (int y = 0; y < num_tags; y++) begin
      if (e[y].valid && !e[y].on_die && e[y].pred == x) begin
        int v;
        v = dep_of(y, depth + 1);
        if (v > r) r = v;
      end
    end
    return r;
  endfunction

  // Whether die d is in dependency mode: YES, NO, or MAYBE while the unit's registered view
  // may differ (a placed read of the last DEP_LAT cycles, a mode that ended within them, a dual
  // placement). The unit marks a chain one link per cycle and registers the mode after that.
  localparam int DEP_LAT = 16;
  longint dep_seen_t[MAX_DIE];
  bit any_placed;  // some read is placed (end_cycle): otherwise no die is in dependency mode
  function int die_dep(int d);
    int r;
    r = NO;
    // The mode follows the placed reads: on from a few cycles after a read's insertion (its
    // mark, then the mode register), off a few cycles after the last one's issue or leave.
    for (int c = C_WR; c <= C_ER && any_placed; c++) begin
      foreach (q[qidx(
          d, c
      )][k]) begin
        int x;
        int v;
        x = q[qidx(d, c)][k];
        if (x < num_tags && !e[x].is_rr && e[x].kind == OPK_READ) begin
          // a requeued read is placed again when its requeue register lets it in, a few
          // cycles after the done: the mode follows as after an insertion; a placed read that
          // leaves (aborted) may have left before its report is seen
          v = (e[x].dual || maybe_gone(x) || now - e[x].t_ins <= DEP_LAT ||
               (e[x].t_req >= 0 && now - e[x].t_req <= DEP_LAT)) ? MAYBE : YES;
          if (v > r) r = v;
        end
      end
    end
    if (r != NO) dep_seen_t[d] = now;
    else if (dep_seen_t[d] >= 0 && now - dep_seen_t[d] <= DEP_LAT) r = MAYBE;
    return r;
  endfunction

  // A program of die d's dependency entries waits for its staging (the unit then lets a write
  // head that is not one go: the programs staged before it hold the slots it needs).
  function bit die_dep_stg(int d);
    for (int c = C_WR; c <= C_ER; c++) begin
      foreach (q[qidx(
          d, c
      )][k]) begin
        int x;
        x = q[qidx(d, c)][k];
        if (dep_of(
                x
            ) != NO && e[x].kind == OPK_PROGRAM && !e[x].stg_err && e[x].stg_cnt != e[x].cwc)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit in_set(int set[$], int x);
    foreach (set[i]) if (set[i] == x) return 1'b1;
    return 1'b0;
  endfunction

  // Every candidate entry that die d may have now; definite = no uncertain flag. In dependency
  // mode the write and erase heads that are not dependency entries are no candidates (a write
  // head still is while a dependency program stages), and every dependency entry that may be
  // eligible is one, wherever it sits in its queue (the designated entry). A head that may or
  // may not be marked a dependency entry yet is taken both ways.
  function void candidates(int d, ref int set[$], output bit definite);
    int dm;
    int s2[$];
    bit def2;
    dm = busy[d] ? NO : die_dep(d);
    if (dm != YES) cand_set(d, 0, set, definite);
    else set.delete();
    if (dm == NO) return;
    definite = 1'b0;
    for (int m = 1; m <= 2; m++) begin
      cand_set(d, m, s2, def2);
      foreach (s2[i]) if (!in_set(set, s2[i])) set.push_back(s2[i]);
    end
    if (offline[d]) return;
    for (int c = C_WR; c <= C_ER; c++) begin
      foreach (q[qidx(
          d, c
      )][k]) begin
        int x;
        x = q[qidx(d, c)][k];
        if (dep_of(x) != NO && elig3(x) != NO && !in_set(set, x)) set.push_back(x);
      end
    end
  endfunction

  // The candidates of rule 5 (dmask: under the dependency mode's mask of the write and erase
  // heads, 1 for the heads that are surely no dependency entries, 2 for those that may not be).
  function void cand_set(int d, int dmask, ref int set[$], output bit definite);
    int h   [NCLS];
    int st  [NCLS];
    int ag  [NCLS];
    int ub  [$];  // uncertain flags: class * 2 + (0 eligibility, 1 age)
    bit el  [NCLS];
    bit agb [NCLS];
    bit rrb [NCLS];
    longint ord [NCLS];
    int c;
    int n;
    int ghosts[$];  // heads that may be present or gone
    int rf_die;
    set.delete();
    definite = 1'b0;
    n = 0;
    if (busy[d]) return;
    rf_die = rf3(d);
    for (c = 0; c < NCLS; c++) begin
      bit behind;
      h[c]   = -1;
      st[c]  = NO;
      ag[c]  = NO;
      behind = 1'b0;
      foreach (q[qidx(
          d, c
      )][k]) begin
        int x;
        x = q[qidx(d, c)][k];
        if (must_leave(x) && leave3(x) == NO) begin
          // a leaving head that waits for its predecessor blocks its queue
          break;
        end else if (must_leave(x)) begin
          behind = 1'b1;
        end else if (e[x].ghost || e[x].dual || (e[x].is_rr && now - e[x].t_ins < INS_LAT)) begin
          // present or gone (ghost), or in this queue or the other one (dual), or a re-read
          // at the front that the unit may not have inserted yet
          if (elig3(x) != NO) ghosts.push_back(x);
          behind = 1'b1;
        end else begin
          h[c] = x;
          break;
        end
      end
      // an offline die takes only a die reset from the head of its erase and maintenance queue
      if (offline[d] && (c != C_ER || (h[c] >= 0 && !is_reset(h[c])))) h[c] = -1;
      if (dmask != 0 && !offline[d] && h[c] >= 0 && (c == C_WR || c == C_ER)) begin
        int hd;
        hd = dep_of(h[c]);
        if ((dmask == 1 ? hd == NO : hd != YES) && !(c == C_WR && die_dep_stg(d))) h[c] = -1;
      end
      if (h[c] >= 0) begin
        st[c] = elig3(h[c]);
        if (behind && st[c] == YES) st[c] = MAYBE;
        if (st[c] == YES && now - e[h[c]].t_ins < INS_LAT) st[c] = MAYBE;
        ag[c] = age3(h[c]);
        // S9: after a suspended operation's end no program or erase ages while a read that
        // was queued then is still queued
        if (c == C_WR || c == C_ER) begin
          if (rf_die == YES) ag[c] = NO;
          else if (rf_die == MAYBE && ag[c] == YES) ag[c] = MAYBE;
        end
      end
      rrb[c] = (h[c] >= 0) && e[h[c]].is_rr;
      ord[c] = (h[c] >= 0) ? e[h[c]].t_ins : 0;
      if (st[c] != NO) n++;
      if (st[c] == MAYBE) ub.push_back(c * 2);
      if (st[c] != NO && ag[c] == MAYBE) ub.push_back(c * 2 + 1);
    end
    n_elig_cls[d] = n;
    for (int m = 0; m < (1 << ub.size()); m++) begin
      int p;
      bit dup;
      for (c = 0; c < NCLS; c++) begin
        el[c]  = (st[c] == YES);
        agb[c] = (ag[c] == YES);
      end
      foreach (ub[b]) begin
        if (m[b]) begin
          if (ub[b] % 2 == 0) el[ub[b]/2] = 1'b1;
          else agb[ub[b]/2] = 1'b1;
        end
      end
      p = pick5(el, agb, rrb, ord);
      if (p >= 0) begin
        dup = 1'b0;
        foreach (set[s]) if (set[s] == h[p]) dup = 1'b1;
        if (!dup) set.push_back(h[p]);
      end
    end
    definite = (ub.size() == 0) && (set.size() == 1) && (ghosts.size() == 0);
    foreach (ghosts[g]) set.push_back(ghosts[g]);
  endfunction

  // Entry y into queue qq at its submission position (the unit appended it at its update),
  // behind the re-reads that lead the queue (R8).
  function void insert_by_seq(int qq, int y);
    foreach (q[qq][k]) begin
      if (!e[q[qq][k]].is_rr && e[q[qq][k]].seq > e[y].seq) begin
        q[qq].insert(k, y);
        return;
      end
    end
    q[qq].push_back(y);
  endfunction

  function int find_in_queue(int x);
    int qq;
    qq = qidx(e[x].die, e[x].cls);
    foreach (q[qq][k]) if (q[qq][k] == x) return k;
    return -1;
  endfunction

  function void remove_from_queue(int x);
    int qq;
    int k;
    qq = qidx(e[x].die, e[x].cls);
    k  = find_in_queue(x);
    if (k >= 0) q[qq].delete(k);
    if (e[x].dual) begin
      qq = qidx(e[x].die, e[x].ncls);
      foreach (q[qq][j]) begin
        if (q[qq][j] == x) begin
          q[qq].delete(j);
          break;
        end
      end
      e[x].dual = 1'b0;
    end
  endfunction

  // Rule 1: the reads placed behind entry p while it was queued, whose update stage saw p
  // already issued or gone (now is within INS_LAT - 1 cycles of their acceptance), go to their
  // own read queue; later ones whose placement cannot be told (p left, its report late) are
  // kept in both queues. A read whose update stage came before p first had to leave (rule 7:
  // p was still queued then) stays placed.
  function void unplace(int p, bit sure);
    for (int y = 0; y < num_tags; y++) begin
      if (e[y].valid && !e[y].on_die && e[y].ppred == p && e[y].cls != e[y].ncls && !e[y].dual)
          begin
        if (!sure && e[p].t_free >= 0 && e[y].t_ins + INS_LAT <= e[p].t_free) begin
          tr($sformatf("%s stays placed: accepted before %s had to leave", ename(y), ename(p)));
        end else if (now - e[y].t_ins <= INS_LAT - 1) begin
          remove_from_queue(y);
          e[y].cls   = e[y].ncls;
          e[y].ppred = -1;
          insert_by_seq(qidx(e[y].die, e[y].cls), y);
          n_placed--;
          tr($sformatf(
             "%s not placed: its predecessor %s was gone at its update", ename(y), ename(p)));
        end else if (!sure) begin
          e[y].dual = 1'b1;
          n_dual++;
          insert_by_seq(qidx(e[y].die, e[y].ncls), y);
          tr($sformatf("%s placed or not: its predecessor %s left unseen", ename(y), ename(p)));
        end
      end
    end
  endfunction

  // Rule 1: the reads placed behind program or erase p on the die, accepted within INS_LAT - 1
  // cycles of its done: the unit's update stage may have seen p done, and placed them or not.
  function void unplace_done(int p);
    for (int y = 0; y < num_tags; y++) begin
      if (e[y].valid && !e[y].on_die && e[y].ppred == p && e[y].cls != e[y].ncls && !e[y].dual &&
          now - e[y].t_ins <= INS_LAT - 1) begin
        e[y].dual = 1'b1;
        n_dual++;
        insert_by_seq(qidx(e[y].die, e[y].ncls), y);
        tr($sformatf("%s placed or not: its predecessor %s ended at its update", ename(y), ename(p)
           ));
      end
    end
  endfunction

  // Rule 3: the successors of x are released (its array operation ended or it left).
  function void release_succ(int x);
    for (int y = 0; y < MAX_E; y++) begin
      if (e[y].valid && e[y].pred == x) begin
        e[y].pred = -1;
        n_pred_released++;
      end
    end
  endfunction

  function void free_entry(int x);
    release_succ(x);
    e[x].valid = 1'b0;
  endfunction

  // Rule 3: the issue of x (it goes on the die) releases the reads that wait only for its issue.
  function void release_rar(int x);
    for (int y = 0; y < MAX_E; y++) begin
      if (e[y].valid && e[y].pred == x && e[y].rar) begin
        e[y].pred = -1;
        n_pred_released++;
        n_rar_issue++;
      end
    end
  endfunction

  function string ename(int x);
    if (x < 0) return "none";
    if (e[x].is_rr) return $sformatf("re-read(tag %0d ctx %0d)", e[x].tag, e[x].ctx);
    return $sformatf("tag %0d", x);
  endfunction

  function string set_str(int set[$]);
    string s;
    s = "{";
    foreach (set[k]) s = {s, (k > 0) ? " " : "", ename(set[k])};
    return {s, "}"};
  endfunction

  function int chain_len(int x);
    int n;
    int p;
    n = 1;
    p = e[x].pred;
    while (p >= 0 && n < MAX_E) begin
      n++;
      p = e[p].pred;
    end
    return n;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Events of one cycle
  // ------------------------------------------------------------------------------------------
  function void begin_cycle(longint cycle, int age_limit);
    now = cycle;
    this.age_limit = age_limit;
  endfunction

  // Rule 1 and 2: a command from qm_cmd_* is inserted at the tail of its die and class.
  function void ev_cmd(int tag, int ring, int kind, int die, bit [19:0] row, int cws, int cwc,
                       int code, bit [7:0] faddr, bit [31:0] fdata);
    int x;
    x = tag;
    tr($sformatf(
       "cmd tag %0d ring %0d kind %0d die %0d blk %0d cw %0d+%0d",
       tag,
       ring,
       kind,
       die,
       row[19:8],
       cws,
       cwc
       ));
    if (e[x].valid) begin
      fail("testbench", $sformatf("tag %0d reused while its entry is outstanding", tag));
      return;
    end
    e[x] = '{default: 0};
    e[x].valid = 1'b1;
    e[x].die = die;
    e[x].kind = kind;
    e[x].row = row;
    e[x].cws = cws;
    e[x].cwc = cwc;
    e[x].code = code;
    e[x].faddr = faddr;
    e[x].fdata = fdata;
    e[x].tag = tag;
    e[x].t_ins = now;
    e[x].t_req = -1;
    e[x].t_free = -1;
    e[x].pred = -1;
    e[x].seq = seq_next++;
    e[x].rf = (kind == OPK_READ && rf_open[die]) ? MAYBE : NO;
    case (kind)
      OPK_READ:    e[x].cls = (ring == RING_HOST_RD) ? C_HRD : C_BRD;
      OPK_PROGRAM: e[x].cls = C_WR;
      default:     e[x].cls = C_ER;
    endcase
    e[x].ncls = e[x].cls;
    e[x].ppred = -1;
    rd_close_t[x] = -1;
    rcv_seen[x] = 1'b0;
    if (kind == OPK_READ) begin
      rd_die[x]  = die;
      rd_blk[x]  = int'(row[19:8]);
      rd_seq[x]  = e[x].seq;
      rd_live[x] = 1'b1;
      rd_rcv[x]  = 0;
    end
    e[x].blk = (kind == OPK_READ) || (kind == OPK_PROGRAM) || (kind == OPK_ERASE);
    tag_bg[tag] = (ring == RING_BG);
    if (e[x].blk) begin
      for (int y = 0; y < MAX_E; y++) begin
        if (y != x && e[y].valid && e[y].blk && e[y].latest && e[y].die == die &&
            e[y].row[19:8] == row[19:8]) begin
          e[x].pred   = y;
          e[y].latest = 1'b0;
          n_pred++;
        end
      end
      // Rule 1: a read behind a program or erase of its block, queued or on the die, or behind
      // a read placed behind one and not yet issued, waits in that entry's queue.
      if (e[x].pred >= 0 && kind == OPK_READ &&
          (e[e[x].pred].cls == C_WR || e[e[x].pred].cls == C_ER) &&
          (e[e[x].pred].kind != OPK_READ || !e[e[x].pred].on_die)) begin
        e[x].cls   = e[e[x].pred].cls;
        e[x].ppred = e[x].pred;
        n_placed++;
      end
      // Rules 2 and 3: a read behind a read (tag entries) waits only for that read's issue, and
      // not at all when the read is already on the die.
      if (e[x].pred >= 0 && kind == OPK_READ && e[e[x].pred].kind == OPK_READ) begin
        e[x].rar = 1'b1;
        if (e[e[x].pred].on_die) begin
          e[x].pred = -1;
          n_rar_ins++;
        end
      end
      e[x].latest = 1'b1;
      if (chain_len(x) > max_chain) max_chain = chain_len(x);
    end
    q[qidx(die, e[x].cls)].push_back(x);
  endfunction

  function int rr_live();
    int n;
    n = 0;
    for (int x = num_tags; x < num_tags + n_rr_pool; x++) begin
      if (e[x].valid && !maybe_gone(x)) n++;
    end
    return n;
  endfunction

  function int rr_used();
    int n;
    n = 0;
    for (int x = num_tags; x < num_tags + n_rr_pool; x++) if (e[x].valid) n++;
    return n;
  endfunction

  // A re-read from rc_rd_*: an entry from the free list, in the class of its command's read.
  function void ev_rr(int tag, int ctx, int die, bit [19:0] row, int cw, int code, int oset,
                      bit is_soft);
    int x;
    tr($sformatf(
       "rr tag %0d ctx %0d die %0d cw %0d oset %0d soft %0d", tag, ctx, die, cw, oset, is_soft));
    if (rr_live() >= nrr) begin
      fail("Entries (re-read free list)", $sformatf(
           "re-read ctx %0d accepted while all %0d re-read entries are in use", ctx, nrr));
    end
    x = -1;
    for (int y = num_tags; y < num_tags + n_rr_pool; y++) begin
      if (!e[y].valid) begin
        x = y;
        break;
      end
    end
    if (x < 0) begin
      fail("testbench", "model re-read pool exhausted");
      return;
    end
    e[x] = '{default: 0};
    e[x].valid = 1'b1;
    e[x].is_rr = 1'b1;
    e[x].die = die;
    e[x].kind = OPK_READ;
    e[x].row = row;
    e[x].cws = cw;
    e[x].cwc = 1;
    e[x].code = code;
    e[x].tag = tag;
    e[x].ctx = ctx;
    e[x].oset = oset;
    e[x].is_soft = is_soft;
    e[x].t_ins = now;
    e[x].t_req = -1;
    e[x].t_free = -1;
    e[x].pred = -1;
    e[x].seq = seq_next++;
    e[x].rf = rf_open[die] ? MAYBE : NO;
    e[x].cls = tag_bg[tag] ? C_BRD : C_HRD;
    e[x].ncls = e[x].cls;
    e[x].ppred = -1;
    // to the front of its queue, behind the re-reads that lead it (R8)
    begin
      int qq;
      int k;
      qq = qidx(die, e[x].cls);
      k  = 0;
      while (k < q[qq].size() && e[q[qq][k]].is_rr) k++;
      q[qq].insert(k, x);
    end
    if (rr_live() > max_rr_live) max_rr_live = rr_live();
    if (rr_used() > max_rr_used) max_rr_used = rr_used();
  endfunction

  // Rule 4: a staging report of a tag's program.
  function void ev_stg(int tag, int cw, int slot, bit err);
    int x;
    x = tag;
    tr($sformatf("stg tag %0d cw %0d slot %0d err %0d", tag, cw, slot, err));
    if (!e[x].valid || e[x].on_die || e[x].kind != OPK_PROGRAM) begin
      // no program waits for it: a late report of a program that has left
      n_stale_stg++;
      return;
    end
    if (err) begin
      e[x].stg_err = 1'b1;
    end else if (e[x].stg_seen[cw]) begin
      fail("testbench", $sformatf("codeword %0d of tag %0d staged twice", cw, tag));
    end else begin
      e[x].stg_seen[cw] = 1'b1;
      e[x].slot[cw] = 8'(slot);
      e[x].stg_cnt++;
    end
  endfunction

  // Rule 8: the tag's entry and every re-read entry of the tag, unless already on the die.
  function void ev_abort(int tag);
    tr($sformatf("abort tag %0d", tag));
    last_abort_t = now;
    for (int x = 0; x < num_tags + n_rr_pool; x++) begin
      if (e[x].valid && !e[x].on_die && !e[x].aborted &&
          ((x == tag && !e[x].is_rr) || (e[x].is_rr && e[x].tag == tag))) begin
        e[x].abort_late = must_leave(x) && leave3(x) != NO;
        e[x].aborted = 1'b1;
        e[x].t_abort = now;
      end else if (e[x].valid && e[x].on_die && !e[x].is_rr && x == tag) begin
        e[x].ab_die  = 1'b1;
        e[x].t_abort = now;
      end
    end
  endfunction

  // Rule 6: an operation appeared on sd_op_* of channel ch in this cycle.
  function void ev_op(int ch, int kind, int ce, int tag, bit [19:0] row, int cws, int cwc, int code,
                      int oset, int nreads, int rctx, bit rctx_vld, bit [7:0] faddr,
                      bit [31:0] fdata, bit [63:0] slots, int slot_w, int cache, bit mp);
    int x;
    int d;
    int k;
    int qq;
    bit found;
    bit ctx_ok;
    bit en_ok;
    string nx;
    string cs;
    d = ch * dies_per_ch + ce;
    x = -1;
    // S9: the unit has taken the done of a suspended operation before it issues anything to the
    // die, so its marks are set; reads accepted from now on are not marked
    rf_open[d] = 1'b0;
    if (sp_on && sp_op(ch, kind, ce, tag, rctx, rctx_vld)) return;
    cs = set_str(cand_h[(now-1)%HIST][d]);
    tr($sformatf(
       "op ch %0d ce %0d kind %0d tag %0d rctx %0d/%0d; candidates %s",
       ch,
       ce,
       kind,
       tag,
       rctx_vld,
       rctx,
       cs
       ));
    if (rctx_vld) begin
      for (int y = num_tags; y < num_tags + n_rr_pool; y++) begin
        if (e[y].valid && e[y].is_rr && !e[y].on_die && e[y].ctx == rctx && e[y].die == d) x = y;
      end
    end else if (tag < num_tags && e[tag].valid && !e[tag].on_die) begin
      x = tag;
    end
    if (x < 0) begin
      fail("rule 6", $sformatf(
           "channel %0d issued kind %0d to die %0d for %s %0d with no queued entry",
           ch,
           kind,
           d,
           rctx_vld ? "re-read ctx" : "tag",
           rctx_vld ? rctx : tag
           ));
      return;
    end
    nx = ename(x);
    // payload of the entry (Interfaces page, sd_op_*)
    if (e[x].die != d)
      fail("sd_op", $sformatf("%s issued to die %0d, queued for die %0d", nx, d, e[x].die));
    if (kind != e[x].kind || row != e[x].row || cws != e[x].cws || cwc != e[x].cwc ||
        code != e[x].code || tag != e[x].tag) begin
      fail("sd_op", $sformatf(
           {
             "%s payload: kind %0d row %h cw %0d+%0d code %0d tag %0d, ",
             "expected kind %0d row %h cw %0d+%0d code %0d tag %0d"
           },
           nx,
           kind,
           row,
           cws,
           cwc,
           code,
           tag,
           e[x].kind,
           e[x].row,
           e[x].cws,
           e[x].cwc,
           e[x].code,
           e[x].tag
           ));
    end
    if (oset != (e[x].is_rr ? e[x].oset : OSET_DEFAULT) ||
        nreads != ((e[x].is_rr && e[x].is_soft) ? 3 : 1) || (e[x].is_rr && rctx != e[x].ctx)) begin
      fail("sd_op", $sformatf(
           "%s: oset %0d nreads %0d rctx %0d, expected oset %0d nreads %0d",
           nx,
           oset,
           nreads,
           rctx,
           e[x].is_rr ? e[x].oset : OSET_DEFAULT,
           (e[x].is_rr && e[x].is_soft) ? 3 : 1
           ));
    end
    if (!e[x].is_rr && (kind == OPK_READ_ID || kind == OPK_GET_FEAT || kind == OPK_SET_FEAT) &&
        (faddr != e[x].faddr || fdata != e[x].fdata)) begin
      fail(
          "sd_op", $sformatf(
          "%s: feature address %h data %h, expected %h %h", nx, faddr, fdata, e[x].faddr, e[x].fdata
          ));
    end
    if (!e[x].is_rr && kind == OPK_PROGRAM && e[x].stg_cnt == e[x].cwc) begin
      for (int i = 0; i < e[x].cwc; i++) begin
        if (((slots >> (i * slot_w)) & ((64'd1 << slot_w) - 1)) != 64'(e[x].slot[i])) begin
          fail("sd_op", $sformatf(
               "%s: slot of codeword %0d is %0d, staged in slot %0d",
               nx,
               i,
               (slots >> (i * slot_w)) & ((64'd1 << slot_w) - 1),
               e[x].slot[i]
               ));
        end
      end
    end
    if (cache != CACHE_NONE || mp) begin
      fail("Extensions", $sformatf(
           "%s: cache %0d mp %0d, but pairing and chaining are not in RTL", nx, cache, mp));
    end
    // die and context state (rule 6, Interfaces page: only to a free sequencer context)
    if (busy[d])
      fail("rule 6", $sformatf(
           "%s issued to die %0d while it is busy with %s", nx, d, ename(d_entry[d])));
    if (offline[d] && !is_reset(x)) begin
      fail("rule 7", $sformatf("%s issued to offline die %0d", nx, d));
    end
    ctx_ok = !ctx_h[(now-1)%HIST][d] || !ctx_h[(now-2)%HIST][d];
    if (!ctx_ok)
      fail("rule 6", $sformatf("%s issued to die %0d whose sequencer context is busy", nx, d));
    en_ok = en_h[(now-1)%HIST] || en_h[(now-2)%HIST];
    if (!en_ok) fail("cfg_enable", $sformatf("%s issued while scheduling is disabled", nx));
    // queue head (rules 5 and 6: only heads; a stale candidate is never issued)
    qq = qidx(e[x].die, e[x].cls);
    k  = e[x].dual ? 0 : find_in_queue(x);
    // a dependency entry goes from anywhere in its queue (the designated entry)
    if (dep_of(x) != NO) begin
      if (k > 0) n_dep_mid++;
      k = 0;
      if (e[x].kind == OPK_PROGRAM || e[x].kind == OPK_ERASE) n_dep_ops++;
      for (int c = C_WR; c <= C_ER; c++) begin
        int hd;
        hd = (q[qidx(d, c)].size() != 0) ? q[qidx(d, c)][0] : -1;
        if (hd >= 0 && hd != x && dep_of(hd) == NO && elig3(hd) == YES) begin
          n_dep_pass++;
          break;
        end
      end
    end else begin
      bit pe_cls;
      bit stg_ok;
      pe_cls = !e[x].is_rr && (kind == OPK_PROGRAM || kind == OPK_ERASE || e[x].cls == C_ER);
      stg_ok = e[x].cls == C_WR && dep_stg_t[d] >= 0 && now - dep_stg_t[d] <= DEP_LAT;
      if (pe_cls && !offline[d] && !stg_ok && die_dep(d) == YES) begin
        // the read behind a program or erase of its block waits for that one only
        fail("dependency", $sformatf(
             "%s (kind %0d) issued to die %0d, which holds a read behind a %s",
             nx,
             kind,
             d,
             "program or erase of its block"
             ));
      end
    end
    for (int i = 0; i < k; i++) begin
      // a dual entry ahead may be in its other queue; a re-read inserted at the front within
      // the decision window may have come after the decision
      int y;
      y = q[qq][i];
      if (!maybe_gone(y) && !e[y].dual && !(e[y].is_rr && now - e[y].t_ins <= WIN)) begin
        fail("rule 5", $sformatf("%s issued from behind %s in its queue", nx, ename(q[qq][i])));
        break;
      end
    end
    if (e[x].aborted) begin
      if (now - e[x].t_abort > RACE) begin
        fail("rule 7", $sformatf("%s issued %0d cycles after its abort", nx, now - e[x].t_abort));
      end else begin
        n_abort_race++;
      end
    end
    if (!e[x].is_rr && e[x].stg_err)
      fail("rule 4", $sformatf("%s issued after a staging error", nx));
    if (!e[x].is_rr && e[x].kind == OPK_PROGRAM && e[x].stg_cnt != e[x].cwc) begin
      fail("rule 3", $sformatf(
           "program %s issued with %0d of %0d codewords staged", nx, e[x].stg_cnt, e[x].cwc));
    end
    if (e[x].pred >= 0 && !maybe_gone(e[x].pred)) begin
      fail("rule 3", $sformatf(
           "%s issued before the array operation of its predecessor %s", nx, ename(e[x].pred)));
    end
    // reads in recovery (R2): no program or erase while an older read of its block is not
    // closed (queued ones are checked below)
    if (!e[x].is_rr && (kind == OPK_PROGRAM || kind == OPK_ERASE)) begin
      for (int y = 0; y < num_tags; y++) begin
        if (y != x && rd_live[y] && rd_rcv[y] > 0 && rd_die[y] == e[x].die &&
            rd_blk[y] == int'(e[x].row[19:8]) && rd_seq[y] < e[x].seq) begin
          fail("Reads in recovery", $sformatf(
               "%s (kind %0d) issued while older read tag %0d of block %0d has %0d %s",
               nx,
               kind,
               y,
               rd_blk[y],
               rd_rcv[y],
               "codewords in recovery"
               ));
        end
      end
      if (rcv_seen[x]) n_rcv_hold++;
    end
    // rule 5 candidate within the decision window
    found = 1'b0;
    for (longint s = now - WIN; s < now; s++) begin
      if (s >= 0 && cand_t[s%HIST] == s) begin
        foreach (cand_h[s%HIST][d][j]) if (cand_h[s%HIST][d][j] == x) found = 1'b1;
      end
    end
    if (!found) begin
      string hs;
      hs = "";
      for (longint s = now - WIN; s < now; s++) begin
        if (s >= 0 && cand_t[s%HIST] == s)
          hs = {hs, $sformatf(" %0d:%s", s, set_str(cand_h[s%HIST][d]))};
      end
      fail("rule 5", $sformatf(
           "die %0d issued %s (class %0d); its candidates were%s", d, nx, e[x].cls, hs));
    end
    // requirements: commands to the same block keep submission order
    if (check_block_order && e[x].blk) begin
      for (int y = 0; y < num_tags; y++) begin
        if (y != x && e[y].valid && e[y].blk && !e[y].on_die && !maybe_gone(
                y
            ) && e[y].die == e[x].die && e[y].row[19:8] == e[x].row[19:8] && e[y].seq < e[x].seq &&
                !(e[y].requeued && e[x].kind == OPK_READ)) begin
          fail("same-block order", $sformatf(
               "%s (kind %0d) issued before the older %s (kind %0d) to the same block %0d",
               nx,
               e[x].kind,
               ename(
                   y
               ),
               e[y].kind,
               e[x].row[19:8]
               ));
        end
      end
    end
    // statistics
    if (n_elig_cls[d] >= 2) n_contended++;
    if ((e[x].cls == C_WR || e[x].cls == C_ER)) begin
      foreach (q[qidx(
          d, C_HRD
      )][j]) begin
        if (j == 0 && elig3(q[qidx(d, C_HRD)][j]) == YES) n_aged_win++;
      end
      if (now - e[x].t_ins > max_wait[e[x].cls]) max_wait[e[x].cls] = now - e[x].t_ins;
    end else if (now - e[x].t_ins > max_wait[e[x].cls]) begin
      max_wait[e[x].cls] = now - e[x].t_ins;
    end
    n_ops++;
    n_ops_cls[e[x].cls]++;
    if (e[x].is_rr) n_rr_ops++;
    if (e[x].is_rr && e[x].is_soft) n_soft_ops++;
    // fairness over the channel's dies (rule 6)
    for (int dd = ch * dies_per_ch; dd < (ch + 1) * dies_per_ch; dd++) begin
      if (dd == d) begin
        waits[dd] = 0;
      end else if (def_ready[dd] && ready_since[dd] >= 0 && ready_since[dd] <= now - RACE) begin
        waits[dd]++;
        if (waits[dd] > max_waits) max_waits = waits[dd];
        if (waits[dd] > dies_per_ch) begin
          fail("rule 6", $sformatf(
               "die %0d passed over by %0d picks of its channel while eligible", dd, waits[dd]));
        end
      end
    end
    ch_idle[ch] = 0;
    // the entry is on the die
    remove_from_queue(x);
    e[x].ghost = 1'b0;
    e[x].on_die = 1'b1;
    busy[d] = 1'b1;
    d_entry[d] = x;
    release_rar(x);
    // a program or erase on the die still places the reads behind it (rule 1); a placed read
    // that is issued no longer does
    if (e[x].kind == OPK_READ) unplace(x, 1'b1);
  endfunction

  // Rule 9: a done of channel ch, die ce was accepted.
  function void ev_done(int ch, int ce, int status, bit [31:0] data, bit off);
    int   d;
    int   x;
    rep_t r;
    d = ch * dies_per_ch + ce;
    tr($sformatf(
       "done ch %0d ce %0d status %h offline %0d (%s)", ch, ce, status, off, ename(d_entry[d])));
    if (!busy[d]) begin
      fail("testbench", $sformatf("done of idle die %0d", d));
      return;
    end
    x = d_entry[d];
    busy[d] = 1'b0;
    d_entry[d] = -1;
    // A requeue (Die scheduler page, "Reads in recovery"): a read that gave its die back goes
    // back to its queue's head, behind the re-reads that lead it, with no report; it stays
    // open, and the die's first reads wait for its queued re-reads.
    if (status == ST_REQUEUE) begin
      int qq;
      qq = qidx(e[x].die, e[x].cls);
      if (e[x].kind != OPK_READ || e[x].is_rr)
        fail("Reads in recovery", $sformatf("requeue of %s, which is not a first read", ename(x)));
      e[x].on_die   = 1'b0;
      e[x].requeued = 1'b1;
      e[x].t_req    = now;
      // marked on the die, it leaves with ABORTED from its queue's head (rule 7)
      if (e[x].ab_die) e[x].aborted = 1'b1;
      // Entries at the front that may have left already (their report not yet seen) are
      // passed over: the unit's head is the first one still there.
      begin
        int k;
        k = 0;
        while (k < q[qq].size() && (rr_or_gone(q[qq][k]) || e[q[qq][k]].dual)) k++;
        q[qq].insert(k, x);
      end
      if (rr_queued3(d) != NO) rrf[d] = 1'b1;
      n_requeue++;
      return;
    end
    // R1: a read command's done with OK leaves its codewords in recovery, any other closes it
    if (!e[x].is_rr && e[x].kind == OPK_READ) begin
      if (status == ST_OK && e[x].cwc > 0) rd_rcv[x] = e[x].cwc;
      else rd_closed(x);
    end
    if (!e[x].is_rr) begin
      r.tag = e[x].tag;
      r.status = status;
      r.data = data;
      exp_done.push_back(r);
    end else if (status != ST_OK) begin
      exp_drop.push_back(e[x].ctx);
    end
    if (off) begin
      if (!offline[d]) t_off[d] = now;
      offline[d] = 1'b1;
    end else if (offline[d] && is_reset(x) && status == ST_OK) begin
      // rule 9: the die is back; its entries that were free to leave may have left already
      for (int y = 0; y < MAX_E; y++) begin
        if (y != x && e[y].valid && !e[y].on_die && e[y].die == d && must_leave(
                y
            ) && leave3(
                y
            ) != NO && !e[y].aborted && (e[y].is_rr || !e[y].stg_err)) begin
          e[y].ghost = 1'b1;
        end
      end
      offline[d] = 1'b0;
      n_online++;
    end
    if (e[x].kind != OPK_READ) unplace_done(x);
    free_entry(x);
  endfunction

  // Entries ahead of a leaving entry x: only leaving entries reported through the other output.
  function void check_leave_position(int x, string what);
    int qq;
    int k;
    longint lv_t;
    string nx;
    nx = ename(x);
    qq = qidx(e[x].die, e[x].cls);
    k  = find_in_queue(x);
    if (k < 0) begin
      fail("rule 7", $sformatf("%s: %s is not queued", what, nx));
      return;
    end
    // a dual entry's position is not known; a dependency entry leaves from anywhere (D3), and
    // its report can come after the placed read behind it has been issued, which ends its
    // dependency: one that was a dependency entry while free to leave may have left then
    if (e[x].dual || dep_of(x) != NO || e[x].dep_lv) k = 0;
    if (!e[x].is_rr && (e[x].kind == OPK_PROGRAM || e[x].kind == OPK_ERASE) && reads3(x) == NO)
      fail("Reads in recovery", $sformatf(
           "%s: %s left while an older read of its block is open", what, nx));
    // A first read leaves once it is aborted or its die is offline; a re-read inserted at the
    // front (R8) after that may be ahead of it when its report is seen.
    lv_t = -1;
    if (!e[x].is_rr) begin
      if (e[x].aborted) lv_t = e[x].t_abort;
      if (offline[e[x].die] && t_off[e[x].die] >= 0 && (lv_t < 0 || t_off[e[x].die] < lv_t))
        lv_t = t_off[e[x].die];
    end
    for (int i = 0; i < k; i++) begin
      int y;
      y = q[qq][i];
      if (lv_t >= 0 && e[y].is_rr && e[y].t_ins + INS_LAT >= lv_t) continue;
      if ((!maybe_gone(y) && !e[y].dual) || (e[y].is_rr == e[x].is_rr && !e[y].dual)) begin
        fail("rule 7", $sformatf("%s: %s left from behind %s", what, nx, ename(y)));
        break;
      end
    end
    if (e[x].pred >= 0) begin
      fail("rule 7", $sformatf("%s: %s left before its predecessor %s", what, nx, ename(e[x].pred)
           ));
    end
    for (int y = 0; y < MAX_E; y++) begin
      if (e[y].valid && e[y].on_die && e[y].blk && e[x].blk && e[y].die == e[x].die &&
          e[y].row[19:8] == e[x].row[19:8] && e[y].seq < e[x].seq) begin
        n_leave_early++;
        break;
      end
    end
    if (!e[x].is_rr && e[x].kind == OPK_PROGRAM && !e[x].stg_err && e[x].stg_cnt != e[x].cwc) begin
      fail("rule 7", $sformatf(
           "%s: program %s left with %0d of %0d codewords staged", what, nx, e[x].stg_cnt, e[x].cwc
           ));
    end
  endfunction

  // sd_done_* transfer.
  function void ev_sd_done(int tag, int status, bit [31:0] data);
    int x;
    tr($sformatf("sd_done tag %0d status %h", tag, status));
    if (exp_done.size() > 0 && exp_done[0].tag == tag) begin
      if (exp_done[0].status != status || exp_done[0].data != data) begin
        fail("rule 9", $sformatf(
             "done of tag %0d: status %h data %h, sequencer reported %h %h",
             tag,
             status,
             data,
             exp_done[0].status,
             exp_done[0].data
             ));
      end
      void'(exp_done.pop_front());
      return;
    end
    x = tag;
    if (tag < num_tags && e[x].valid && !e[x].on_die && e[x].ghost && !e[x].is_rr) begin
      // it may also have stayed and been aborted since
      if (status != ST_DIE_OFFLINE && !(e[x].aborted && status == ST_ABORTED)) begin
        fail("rule 7", $sformatf(
             "tag %0d left while its die was offline with status %h, expected DIE_OFFLINE",
             tag,
             status
             ));
      end
      // it left while its die was offline
      n_leave_offline++;
      if (e[x].kind == OPK_PROGRAM && !e[x].stg_err && e[x].stg_cnt == e[x].cwc) begin
        for (int i = 0; i < e[x].cwc; i++) begin
          if (!e[x].freed[i]) exp_free.push_back(int'(e[x].slot[i]));
        end
      end
      remove_from_queue(x);
      unplace(x, 1'b0);
      if (e[x].kind == OPK_READ) rd_closed(x);
      free_entry(x);
      return;
    end
    if (tag < num_tags && must_leave(x) && !e[x].is_rr) begin
      bit ok;
      string exp_s;
      check_leave_position(x, "sd_done");
      if (e[x].aborted && e[x].abort_late) begin
        // the abort met an entry that may have left in that cycle (rule 8: not marked then)
        ok = (status == ST_ABORTED) || (status == (offline[e[x].die] ? ST_DIE_OFFLINE :
                                                   ST_HOST_RD_ERR));
        exp_s = "ABORTED or the status it was leaving with";
        n_leave_abort++;
      end else if (e[x].aborted) begin
        ok = (status == ST_ABORTED);
        exp_s = "ABORTED";
        n_leave_abort++;
      end else if (offline[e[x].die]) begin
        // precedence of the Interfaces page: DIE_OFFLINE before HOST_RD_ERR
        ok = (status == ST_DIE_OFFLINE);
        exp_s = "DIE_OFFLINE";
        n_leave_offline++;
      end else if (e[x].stg_err) begin
        ok = (status == ST_HOST_RD_ERR);
        exp_s = "HOST_RD_ERR";
        n_leave_stg++;
      end else begin
        ok = 1'b0;
        exp_s = "no leave";
      end
      if (!ok)
        fail("rule 7", $sformatf("tag %0d left with status %h, expected %s", tag, status, exp_s));
      // a program whose codewords were all staged gives its slots back on sd_free_*
      if (e[x].kind == OPK_PROGRAM && !e[x].stg_err) begin
        for (int i = 0; i < e[x].cwc; i++) begin
          if (!e[x].freed[i]) exp_free.push_back(int'(e[x].slot[i]));
        end
      end
      remove_from_queue(x);
      unplace(x, 1'b0);
      if (e[x].kind == OPK_READ) rd_closed(x);
      free_entry(x);
      return;
    end
    if (exp_done.size() > 0) begin
      fail("rule 9/10", $sformatf(
           "sd_done of tag %0d status %h: not a leaving head, and the next done report is tag %0d",
           tag,
           status,
           exp_done[0].tag
           ));
    end else begin
      fail("rule 9", $sformatf("unexpected sd_done of tag %0d status %h", tag, status));
    end
  endfunction

  // rc_cw_* transfer: a codeword of a read command has left recovery (R1).
  function void ev_cw(int tag);
    tr($sformatf("cw report tag %0d", tag));
    n_cw_rep++;
    if (!rd_live[tag] || rd_rcv[tag] <= 0) begin
      fail("testbench", $sformatf("codeword report of tag %0d, which has none in recovery", tag));
      return;
    end
    rd_rcv[tag]--;
    if (rd_rcv[tag] == 0) rd_closed(tag);
  endfunction

  // Whether some program or erase waits only for reads in recovery (for test statistics).
  function void note_rcv_wait();
    for (int x = 0; x < num_tags; x++) begin
      if (e[x].valid && !e[x].on_die && !e[x].is_rr &&
          (e[x].kind == OPK_PROGRAM || e[x].kind == OPK_ERASE) && !rcv_seen[x]) begin
        for (int y = 0; y < num_tags; y++) begin
          if (y != x && rd_live[y] && rd_rcv[y] > 0 && rd_die[y] == e[x].die &&
              rd_blk[y] == int'(e[x].row[19:8]) && rd_seq[y] < e[x].seq)
            rcv_seen[x] = 1'b1;
        end
      end
    end
  endfunction

  // sd_free_* transfer: a slot of a program that left (or is leaving) with all codewords staged.
  function void ev_free(int slot);
    tr($sformatf("free slot %0d", slot));
    n_free++;
    foreach (exp_free[k]) begin
      if (exp_free[k] == slot) begin
        exp_free.delete(k);
        return;
      end
    end
    for (int x = 0; x < num_tags; x++) begin
      if (e[x].valid && !e[x].is_rr && maybe_gone(
              x
          ) && e[x].kind == OPK_PROGRAM && !e[x].stg_err && e[x].stg_cnt == e[x].cwc) begin
        for (int i = 0; i < e[x].cwc; i++) begin
          if (!e[x].freed[i] && int'(e[x].slot[i]) == slot) begin
            e[x].freed[i] = 1'b1;
            return;
          end
        end
      end
    end
    fail("rule 7", $sformatf("sd_free of slot %0d, which no leaving program holds", slot));
  endfunction

  // sd_rd_drop_* transfer.
  function void ev_drop(int ctx);
    tr($sformatf("drop ctx %0d", ctx));
    if (exp_drop.size() > 0 && exp_drop[0] == ctx) begin
      void'(exp_drop.pop_front());
      n_drop_done++;
      return;
    end
    for (int x = num_tags; x < num_tags + n_rr_pool; x++) begin
      if (e[x].valid && e[x].ctx == ctx && !e[x].on_die && e[x].ghost) begin
        remove_from_queue(x);
        free_entry(x);
        n_drop_leave++;
        return;
      end
      if (e[x].valid && e[x].ctx == ctx && must_leave(x)) begin
        check_leave_position(x, "sd_rd_drop");
        remove_from_queue(x);
        free_entry(x);
        n_drop_leave++;
        return;
      end
    end
    fail("rule 7/9", $sformatf("unexpected re-read drop of ctx %0d", ctx));
  endfunction

  // After the events: the candidates of the next cycle and the progress checks.
  // ctx_busy: cs_ctx_busy of this cycle; op_busy: channels whose sd_op_* holds an operation.
  function void end_cycle(bit [63:0] ctx_busy, bit [31:0] op_busy, bit enable, int stall_max);
    int h;
    h = int'(now % HIST);
    if (trace && ctx_busy != ctx_h[(now-1)%HIST]) tr($sformatf("ctx busy %h", ctx_busy));
    note_rcv_wait();
    ctx_h[h]  = ctx_busy;
    en_h[h]   = enable;
    cand_t[h] = now;
    for (int d = 0; d < ndie; d++) if (rrf[d] && rr_queued3(d) == NO) rrf[d] = 1'b0;
    for (int x = 0; x < num_tags; x++) begin
      if (must_leave(x) && !e[x].dep_lv && dep_of(x) != NO) e[x].dep_lv = 1'b1;
      if (must_leave(x) && e[x].t_free < 0) e[x].t_free = now;
    end
    any_placed = 1'b0;
    for (int x = 0; x < num_tags; x++) begin
      if (e[x].valid && !e[x].on_die && !e[x].is_rr && e[x].kind == OPK_READ &&
          (e[x].cls == C_WR || e[x].cls == C_ER))
        any_placed = 1'b1;
    end
    for (int d = 0; d < ndie; d++) begin
      bit definite;
      bit rdy;
      if (any_placed && die_dep_stg(d)) dep_stg_t[d] = now;
      candidates(d, cand_h[h][d], definite);
      rdy = definite && !die_has_leave(d) && enable && en_h[(now-1)%HIST] && en_h[(now-2)%HIST] &&
          !ctx_busy[d] && !ctx_h[(now-1)%HIST][d] && !ctx_h[(now-2)%HIST][d];
      if (rdy != def_ready[d]) tr($sformatf("die %0d ready %0d %s", d, rdy, set_str(cand_h[h][d])));
      if (rdy && !def_ready[d]) ready_since[d] = now;
      if (!rdy) begin
        ready_since[d] = -1;
        waits[d] = 0;
      end
      def_ready[d] = rdy;
    end
    // a channel with an eligible die, a free context and an empty operation register issues
    for (int c = 0; c < num_ch; c++) begin
      int wait_die;
      bit blocked;
      int n_rdy;
      wait_die = -1;
      blocked = 1'b0;
      n_rdy = 0;
      for (int d = c * dies_per_ch; d < (c + 1) * dies_per_ch; d++) n_rdy += def_ready[d];
      if (n_rdy >= 2) n_multi_ready++;
      for (int d = c * dies_per_ch; d < (c + 1) * dies_per_ch; d++) begin
        if (def_ready[d] && ready_since[d] <= now - RACE) wait_die = d;
        if (die_has_leave(d)) blocked = 1'b1;
      end
      // Rule 8: every issue decided in an abort's cycle or the three after it is dropped, and
      // the dropped decision holds its channel as an issue would (three cycles, then the three
      // arbitration stages): a channel is not idle by choice within ABORT_GAP cycles of one.
      if (wait_die < 0 || blocked || now - last_abort_t <= ABORT_GAP) begin
        ch_idle[c] = 0;
      end else if (!op_busy[c]) begin
        ch_idle[c]++;
        if (ch_idle[c] > stall_max) begin
          fail("rule 6", $sformatf(
               {
                 "channel %0d issued nothing for %0d cycles while die ",
                 "%0d had a candidate and a free context"
               },
               c,
               ch_idle[c],
               wait_die
               ));
          ch_idle[c] = 0;
        end
      end
    end
  endfunction

  // Rules 7 and 10: a head that is free to leave leaves while the report outputs drain. Counted
  // only in cycles where sd_done_* and sd_rd_drop_* are taken and no slot free is pending;
  // the bound covers the heads of every queue of the channel taking their turns.
  function void progress(bit out_ready, int leave_max);
    for (int k = 0; k < ndie * NCLS; k++) begin
      int x;
      if (q[k].size() == 0) continue;
      x = q[k][0];
      if (must_leave(x) && leave3(x) == YES) begin
        if (out_ready) e[x].leave_wait++;
        if (e[x].leave_wait > leave_max) begin
          fail(
              "rule 7", $sformatf(
              "%s free to leave at its queue head for %0d drained cycles", ename(x), e[x].leave_wait
              ));
          e[x].leave_wait = 0;
        end
      end
    end
  endfunction

  // Nothing queued, nothing on a die, no report outstanding.
  function bit idle();
    for (int x = 0; x < MAX_E; x++) if (e[x].valid) return 1'b0;
    return exp_done.size() == 0 && exp_drop.size() == 0 && exp_free.size() == 0;
  endfunction

  function string pending_str();
    string s;
    int n;
    s = "";
    n = 0;
    for (int x = 0; x < MAX_E && n < 6; x++) begin
      if (e[x].valid) begin
        s = {
          s,
          $sformatf(
              " %s(die %0d cls %0d%s%s%s%s)",
              ename(
                  x
              ),
              e[x].die,
              e[x].cls,
              e[x].on_die ? " on die" : "",
              must_leave(
                  x
              ) ? " leaving" : "",
              e[x].pred >= 0 ? " waits" : "",
              (!e[x].is_rr && e[x].kind == OPK_PROGRAM &&
                           e[x].stg_cnt != e[x].cwc) ? " unstaged" : ""
          )
        };
        n++;
      end
    end
    return $sformatf(
        "%0d done, %0d drop reports and %0d slot frees due;%s",
        exp_done.size(),
        exp_drop.size(),
        exp_free.size(),
        s
    );
  endfunction


  // ------------------------------------------------------------------------------------------
  // Suspend and resume
  // ------------------------------------------------------------------------------------------
  localparam int SP_NONE = 0;  // no suspend in progress on the die
  localparam int SP_ISSUED = 1;  // OPK_SUSPEND sent, its done not yet seen
  localparam int SP_HELD = 2;  // the operation is suspended (susp_done = 0)
  localparam int SP_CROSSED = 3;  // the suspend found the operation finished (susp_done = 1)
  localparam int SP_RESUMING = 4;  // OPK_RESUME sent, its done not yet seen
  localparam int SP_AFTER = 5;  // resumed: reads wait for the operation's done
  localparam int SP_LAT = 64;  // cycles from an eligible read to the suspend (checked bound)

  bit sp_on;
  int sp_reads;  // cfg_susp_reads
  int sp_time;  // cfg_susp_time (units of 64 cycles)
  int sp_state[MAX_DIE];
  int sp_entry[MAX_DIE];  // the suspended program or erase
  int sp_rd[MAX_DIE];  // read on the die while suspended, -1 when none
  int sp_nrd[MAX_DIE];  // reads issued during this suspend
  longint sp_held_t[MAX_DIE];
  longint sp_idle_t[MAX_DIE];  // since when the suspended die has had no read to serve
  longint sp_pe_end_t[MAX_DIE];  // done of the die's last program or erase
  longint sp_wait_t[MAX_DIE];  // since when a suspend is due (-1: none due)
  longint sp_hrd_t[MAX_DIE];  // since when a host read has been eligible at its head (-1)
  bit sp_once[MAX_E];  // the program or erase entry has been suspended
  // S9: a suspended operation of the die has ended and the die has had no operation since (the
  // unit may still mark the reads accepted meanwhile)
  bit rf_open[MAX_DIE];
  int n_rf_start;  // ends of suspended operations
  int n_rf_marked;  // reads queued at such an end
  // statistics
  int n_susp;
  int n_susp_held;
  int n_susp_cross;
  int n_susp_late;  // suspends that found the die's operation already done
  int n_susp_wdr;  // suspends withdrawn by the sequencer (done status ABORTED)
  int n_resume;
  int n_susp_rd;
  int n_susp_rd_hrd;
  int n_susp_rd_brd;
  int n_susp_rd_rr;
  int n_susp_by_count;
  int max_susp_rd;

  function void sp_reset();
    for (int d = 0; d < MAX_DIE; d++) begin
      sp_state[d] = SP_NONE;
      sp_entry[d] = -1;
      sp_rd[d] = -1;
      sp_nrd[d] = 0;
      sp_held_t[d] = -1;
      sp_idle_t[d] = -1;
      sp_pe_end_t[d] = -1000;
      sp_wait_t[d] = -1;
      sp_hrd_t[d] = -1;
      rf_open[d] = 1'b0;
    end
    for (int x = 0; x < MAX_E; x++) sp_once[x] = 1'b0;
  endfunction

  // S9: a suspended program or erase of die d has ended (sure: the unit takes this done after
  // every suspend of the operation). The unit marks every read of the die's read queues accepted
  // up to the cycle in which it takes the done, one or more cycles from now: the reads queued
  // now are marked YES, MAYBE where their queue is uncertain or the unit may not have counted
  // the end; reads accepted from now until the die's next operation MAYBE (ev_cmd, ev_rr).
  function void rf_start(int d, bit sure);
    n_rf_start++;
    rf_open[d] = 1'b1;
    for (int x = 0; x < MAX_E; x++) begin
      if (e[x].valid && !e[x].on_die && e[x].die == d && e[x].kind == OPK_READ &&
          (e[x].cls == C_HRD || e[x].cls == C_BRD || e[x].dual)) begin
        if (sure && !e[x].dual) e[x].rf = YES;
        else if (e[x].rf == NO) e[x].rf = MAYBE;
        n_rf_marked++;
      end
    end
  endfunction

  // S9: whether die d's programs and erases are kept from aging: YES while a surely marked read
  // is surely in its read queue, MAYBE while one may be (or the unit's marks may still come).
  function int rf3(int d);
    int r;
    bit sure;
    if (n_rf_start == 0) return NO;
    r = rf_open[d] ? MAYBE : NO;
    for (int x = 0; x < MAX_E; x++) begin
      if (e[x].valid && !e[x].on_die && e[x].die == d && e[x].rf != NO) begin
        sure = e[x].rf == YES && !e[x].dual && (e[x].cls == C_HRD || e[x].cls == C_BRD);
        if (sure && !maybe_gone(x)) return YES;
        r = MAYBE;
      end
    end
    return r;
  endfunction

  function void sp_cfg(bit on, int reads, int time_units);
    sp_on = on;
    sp_reads = reads;
    sp_time = time_units;
  endfunction

  function bit sp_is_pe(int x);
    return x >= 0 && !e[x].is_rr && (e[x].kind == OPK_PROGRAM || e[x].kind == OPK_ERASE);
  endfunction

  // The head of the die's host or background read queue that is eligible now (-1: none).
  function int sp_read_head(int d, bit host_only);
    for (int c = C_HRD; c <= (host_only ? C_HRD : C_BRD); c++) begin
      if (q[qidx(d, c)].size() != 0) begin
        int x;
        x = q[qidx(d, c)][0];
        if (!must_leave(x) && elig3(x) == YES && now - e[x].t_ins >= INS_LAT) return x;
      end
    end
    return -1;
  endfunction

  // A read queued for die d. One aborted in the last WIN cycles counts if it may have been an
  // eligible head before its abort (the suspend is decided from registered state, S1, older
  // than the abort's mark); one aborted before that never does (a head that is to leave
  // without an operation is no waiting read, S1).
  function bit sp_read_queued(int d);
    for (int c = C_HRD; c <= C_BRD; c++) begin
      foreach (q[qidx(
          d, c
      )][k]) begin
        int x;
        x = q[qidx(d, c)][k];
        if (!must_leave(x) || (e[x].aborted && e[x].sp_hd && now - e[x].t_abort <= WIN))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // S1: mark the reads of die d's read queues that may be eligible heads now, not aborted: in
  // the unit's queue (counted from one cycle before the insertion latency), not surely
  // ineligible, and behind only entries that may have left. Called at the end of a cycle, after
  // that cycle's abort: a read aborted in this cycle, which the unit still counts in it, is not
  // marked now; the early cycle of the insertion latency stands for it.
  function void sp_mark_heads(int d);
    for (int c = C_HRD; c <= C_BRD; c++) begin
      foreach (q[qidx(
          d, c
      )][k]) begin
        int x;
        x = q[qidx(d, c)][k];
        if (!e[x].aborted && elig3(x) != NO && now - e[x].t_ins >= INS_LAT - 1) e[x].sp_hd = 1'b1;
        if (!maybe_gone(x)) break;
      end
    end
  endfunction

  // An operation on sd_op_* of channel ch: suspend, resume, or a read to a die with a suspend
  // in progress, checked here (true); anything else goes to the rules of ev_op (false).
  function bit sp_op(int ch, int kind, int ce, int tag, int rctx, bit rctx_vld);
    int d;
    int x;
    int qc;
    int kq;
    d = ch * dies_per_ch + ce;
    if (kind == OPK_SUSPEND) begin
      n_susp++;
      tr($sformatf("suspend die %0d (%s, state %0d)", d, ename(d_entry[d]), sp_state[d]));
      if (sp_state[d] != SP_NONE) begin
        fail("Extensions (suspend)", $sformatf(
             "second suspend on die %0d while a suspend is in progress (state %0d)", d, sp_state[d]
             ));
        return 1'b1;
      end
      if (!busy[d] || !sp_is_pe(d_entry[d])) begin
        // The operation may have ended in the last cycles (its done raced the decision).
        if (now - sp_pe_end_t[d] > RACE)
          fail("Extensions (suspend)", $sformatf(
               "suspend on die %0d, which is busy with %s",
               d,
               busy[d] ? ename(
                   d_entry[d]
               ) : "nothing"
               ));
        n_susp_late++;
        // the unit may have taken the operation's done after this suspend: reads first then
        if (now - sp_pe_end_t[d] <= RACE) rf_start(d, 1'b0);
        sp_state[d] = SP_ISSUED;
        sp_entry[d] = -1;
        sp_nrd[d]   = 0;
        return 1'b1;
      end
      x = d_entry[d];
      if (sp_once[x])
        fail("Extensions (suspend)", $sformatf("%s suspended a second time on die %0d", ename(x), d
             ));
      if (!sp_read_queued(d))
        fail("Extensions (suspend)", $sformatf("suspend on die %0d with no read queued for it", d));
      sp_once[x]   = 1'b1;
      sp_state[d]  = SP_ISSUED;
      sp_entry[d]  = x;
      sp_nrd[d]    = 0;
      sp_wait_t[d] = -1;
      return 1'b1;
    end
    if (kind == OPK_RESUME) begin
      n_resume++;
      tr($sformatf("resume die %0d (state %0d, %0d reads)", d, sp_state[d], sp_nrd[d]));
      // (a read still on the die is allowed: the sequencer holds the resume until it is done)
      if (sp_state[d] != SP_HELD)
        fail("Extensions (resume)", $sformatf(
             "resume on die %0d whose operation is not suspended (state %0d)", d, sp_state[d]));
      if (sp_nrd[d] >= sp_reads) n_susp_by_count++;
      sp_state[d] = SP_RESUMING;
      return 1'b1;
    end
    // A die whose operation has ended while its suspend's done is due: a read picked while it
    // was suspended may still come (the decision predates the done), checked here; later ones
    // follow rule 6.
    if (sp_state[d] == SP_NONE || kind != OPK_READ) return 1'b0;
    if (!busy[d] && now - sp_pe_end_t[d] > WIN) return 1'b0;
    if (busy[d] && !sp_is_pe(d_entry[d])) return 1'b0;
    // a read while a suspend is in progress
    x = -1;
    if (rctx_vld) begin
      for (int y = num_tags; y < num_tags + n_rr_pool; y++)
      if (e[y].valid && e[y].is_rr && !e[y].on_die && e[y].ctx == rctx && e[y].die == d) x = y;
    end else if (tag < num_tags && e[tag].valid && !e[tag].on_die) begin
      x = tag;
    end
    if (x < 0) begin
      fail("Extensions (suspend)", $sformatf("read to suspended die %0d with no queued entry", d));
      return 1'b1;
    end
    if (sp_state[d] == SP_RESUMING || sp_state[d] == SP_AFTER) begin
      // after the resume reads wait for the operation's done (after a crossing they run while
      // the operation's done is still due, as while suspended)
      if (busy[d])
        fail("Extensions (suspend)", $sformatf(
             "%s issued to die %0d after its resume, before the end of %s",
             ename(
                 x
             ),
             d,
             ename(
                 d_entry[d]
             )
             ));
      return 1'b0;
    end
    if (sp_rd[d] >= 0)
      fail("Extensions (suspend)", $sformatf(
           "%s issued to suspended die %0d while %s is on it", ename(x), d, ename(sp_rd[d])));
    // A read whose placement is uncertain (dual) is in its read queue and in a write or erase
    // queue; issued to a suspended die it came from its read queue (S3: a placed read waits
    // for the operation's end), so its position there is the one checked.
    qc = e[x].dual ? e[x].ncls : e[x].cls;
    kq = -1;
    foreach (q[qidx(d, qc)][k]) if (kq < 0 && q[qidx(d, qc)][k] == x) kq = k;
    if (kq != 0) begin
      bit ahead;
      ahead = 1'b0;
      for (int k = 0; k < kq; k++) begin
        int y;
        y = q[qidx(d, qc)][k];
        // a re-read inserted at the front within the decision window may have come after the
        // decision (R8), as for the issue check of rule 5
        if (!maybe_gone(y) && !e[y].dual && !(e[y].is_rr && now - e[y].t_ins <= WIN)) ahead = 1'b1;
      end
      if (ahead)
        fail("Extensions (suspend)", $sformatf(
             "%s issued from behind the head of its queue", ename(x)));
    end
    if (e[x].pred >= 0 && !maybe_gone(e[x].pred))
      fail("Extensions (suspend)", $sformatf("%s issued before its predecessor's end", ename(x)));
    // (a re-read heading the background-read queue goes before a first read, rule 5)
    if (qc == C_BRD && !e[x].is_rr && sp_read_head(
            d, 1'b1
        ) >= 0 && !e[sp_read_head(
            d, 1'b1
        )].dual && sp_hrd_t[d] >= 0 && now - sp_hrd_t[d] > WIN)
      fail("Extensions (suspend)", $sformatf(
           "background %s issued while host read %s waited", ename(x), ename(sp_read_head(d, 1'b1))
           ));
    sp_nrd[d]++;
    if (sp_nrd[d] > sp_reads)
      fail("Extensions (suspend)", $sformatf(
           "read %0d on die %0d in one suspend, limit %0d", sp_nrd[d], d, sp_reads));
    if (sp_nrd[d] > max_susp_rd) max_susp_rd = sp_nrd[d];
    n_susp_rd++;
    if (e[x].is_rr) n_susp_rd_rr++;
    else if (e[x].cls == C_HRD) n_susp_rd_hrd++;
    else n_susp_rd_brd++;
    n_ops++;
    n_ops_cls[e[x].cls]++;
    if (e[x].is_rr) n_rr_ops++;
    tr($sformatf("read %s to suspended die %0d (read %0d of the suspend)", ename(x), d, sp_nrd[d]));
    remove_from_queue(x);
    e[x].ghost   = 1'b0;
    e[x].on_die  = 1'b1;
    sp_idle_t[d] = -1;
    release_rar(x);
    if (!busy[d]) begin
      // the operation has ended: the read is alone on the die
      busy[d] = 1'b1;
      d_entry[d] = x;
    end else begin
      sp_rd[d] = x;
    end
    return 1'b1;
  endfunction

  // A done of channel ch, die ce was accepted, with its kind and susp_done: suspend, resume and
  // the reads served while suspended are handled here (true); the rest by ev_done (false).
  function bit sp_done(int ch, int ce, int kind, int status, bit [31:0] data, bit off,
                       bit susp_done);
    int d;
    d = ch * dies_per_ch + ce;
    if (kind == OPK_SUSPEND) begin
      tr($sformatf("suspend done die %0d susp_done %0d status %0d", d, susp_done, status));
      if (sp_state[d] != SP_ISSUED) begin
        fail("Extensions (suspend)", $sformatf("suspend done on die %0d with no suspend", d));
        return 1'b1;
      end
      if (status == ST_ABORTED) begin
        // withdrawn by the sequencer (S2): no command went to the bus, the operation is on the
        // die again, unsuspended, and a later read may suspend it
        n_susp_wdr++;
        if (sp_entry[d] >= 0) sp_once[sp_entry[d]] = 1'b0;
        sp_state[d]  = SP_NONE;
        sp_entry[d]  = -1;
        sp_wait_t[d] = -1;
        return 1'b1;
      end
      if (susp_done || sp_entry[d] < 0) begin
        n_susp_cross++;
        sp_state[d] = (sp_entry[d] >= 0 && busy[d] && d_entry[d] == sp_entry[d]) ? SP_CROSSED :
            SP_NONE;
      end else begin
        n_susp_held++;
        sp_state[d]  = SP_HELD;
        sp_held_t[d] = now;
        sp_idle_t[d] = -1;
      end
      return 1'b1;
    end
    if (kind == OPK_RESUME) begin
      tr($sformatf("resume done die %0d", d));
      if (sp_state[d] == SP_RESUMING) sp_state[d] = SP_AFTER;
      else if (sp_state[d] != SP_NONE)
        fail("Extensions (resume)", $sformatf("resume done on die %0d in state %0d", d, sp_state[d]
             ));
      return 1'b1;
    end
    if (sp_rd[d] >= 0 && !busy[d]) begin
      fail("testbench", $sformatf("die %0d has a read on it but no suspended operation", d));
      return 1'b0;
    end
    if (sp_rd[d] >= 0 && kind == OPK_READ) begin
      // the read served while suspended: rule 9 for it, the program or erase stays on the die
      int keep;
      keep = d_entry[d];
      d_entry[d] = sp_rd[d];
      sp_rd[d] = -1;
      ev_done(ch, ce, status, data, off);
      busy[d] = 1'b1;
      d_entry[d] = keep;
      sp_idle_t[d] = now;
      return 1'b1;
    end
    if (busy[d] && sp_is_pe(d_entry[d])) begin
      // the program's or erase's own done
      if (sp_state[d] == SP_HELD)
        fail("Extensions (suspend)", $sformatf(
             "%s completed on die %0d while suspended, with no resume", ename(d_entry[d]), d));
      if (sp_state[d] == SP_ISSUED) sp_entry[d] = -1;  // its suspend done follows (crossing)
      else sp_state[d] = SP_NONE;
      if (sp_once[d_entry[d]]) rf_start(d, 1'b1);
      sp_once[d_entry[d]] = 1'b0;
      sp_pe_end_t[d] = now;
      if (sp_rd[d] >= 0) begin
        // a read sent after a suspend that crossed: it stays on the die alone
        ev_done(ch, ce, status, data, off);
        busy[d] = 1'b1;
        d_entry[d] = sp_rd[d];
        sp_rd[d] = -1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Per cycle: a suspend due (an eligible read for a die busy with an unsuspended program or
  // erase) comes within SP_LAT cycles; a suspended die past its read count or time limit, with
  // no read on it, is resumed within SP_LAT cycles.
  function void sp_end_cycle(bit [63:0] op_busy);
    if (!sp_on) return;
    for (int d = 0; d < ndie; d++) begin
      int ch;
      ch = d / dies_per_ch;
      sp_mark_heads(d);
      // only a host read surely in its read queue waits there (a dual one may be placed, S3)
      if (sp_read_head(d, 1'b1) < 0 || e[sp_read_head(d, 1'b1)].dual) sp_hrd_t[d] = -1;
      else if (sp_hrd_t[d] < 0) sp_hrd_t[d] = now;
      // A dual read (placed in a write or erase queue or not, rule 1) may be a placed read,
      // which requests no suspend (S1): only a read surely in a read queue makes one due.
      if (busy[d] && sp_is_pe(
              d_entry[d]
          ) && !sp_once[d_entry[d]] && sp_state[d] == SP_NONE && !offline[d] && sp_read_head(
              d, 1'b0
          ) >= 0 && !e[sp_read_head(
              d, 1'b0
          )].dual) begin
        if (sp_wait_t[d] < 0) sp_wait_t[d] = now;
        if (op_busy[ch]) sp_wait_t[d]++;  // the channel's operation register is taken
        if (now - sp_wait_t[d] > SP_LAT) begin
          fail("Extensions (suspend)", $sformatf(
               "die %0d busy with %s: no suspend %0d cycles after read %s became eligible",
               d,
               ename(
                   d_entry[d]
               ),
               now - sp_wait_t[d],
               ename(
                   sp_read_head(d, 1'b0)
               )
               ));
          sp_wait_t[d] = now;
        end
      end else begin
        sp_wait_t[d] = -1;
      end
      if (sp_state[d] == SP_HELD && sp_rd[d] < 0) begin
        bit due;
        due = (sp_nrd[d] >= sp_reads) || (now - sp_held_t[d] > 64 * longint'(sp_time));
        if (!due || sp_idle_t[d] < 0) sp_idle_t[d] = now;
        if (op_busy[ch]) sp_idle_t[d]++;
        if (now - sp_idle_t[d] > SP_LAT) begin
          fail("Extensions (resume)", $sformatf(
               "die %0d still suspended %0d cycles after its limit (%0d reads)",
               d,
               now - sp_idle_t[d],
               sp_nrd[d]
               ));
          sp_idle_t[d] = now;
        end
      end
    end
  endfunction
endclass
