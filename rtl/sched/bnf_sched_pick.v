// bnf_sched_pick: the die scheduler's arbitration pipeline (the Die scheduler page, "Rules":
// per-die candidates, the channel round robin, heads that leave without an operation).
// Function: stage 1 registers one candidate per die (a head that must leave without an
//   operation, else the oldest aged head by bnf_sched_age's order, else host read, background
//   read, write, erase, a re-read heading the background-read queue before a first read heading
//   the host one; no write or erase class while the suspend controller blocks them, nor their
//   aging while it says reads first; only chain reads on a die with an open cache-read chain;
//   the queue's partner when the head pairs, the chain successor when it is a read; no write
//   head that the pairing hold holds; in dependency mode only dependency entries of the write
//   and erase classes, the designated one from anywhere in its queue; ex_mid marks an entry
//   taken from behind its queue's head), the die's "read waiting" bit (an eligible read head not
//   to leave without an operation: suspend controller, sequencer) and "read at a head" bit (one
//   to leave included: resume); stage 2 registers one pick per channel: a die's suspend or
//   resume request first (lowest die), else the round robin over its dies; stage 3 chooses one
//   channel per cycle (round robin over channels) into ex_* (ex_aux: a suspend or resume).
// Hazards: a channel that won stage 3 is held for HOLD cycles, until its candidates and pick are
//   recomputed after the pop; its die pointer moves in the hold, past a die whose decision was
//   carried out (ex_pop) only. Stage 3 checks the context-busy flag and the op register.
// Latency: a change of a queue head reaches ex_* after three cycles (four for an aged head).
// Handshakes: none; ex_valid is a one-cycle decision that the scheduler acts on.
`include "bnf_assert.vh"

module bnf_sched_pick #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NE          = 80,  // entries
    parameter integer NTAGS       = 64,  // entries NTAGS .. NE - 1 are re-reads
    parameter integer NQ_PER_DIE  = 4    // classes
) (
    // clock and reset
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // queue heads, queue q = die * NQ_PER_DIE + class
    input  wire [                NUM_CH*DIES_PER_CH*NQ_PER_DIE-1:0] q_ne,
    input  wire [     NUM_CH*DIES_PER_CH*NQ_PER_DIE*$clog2(NE)-1:0] q_head,
    // per-entry flags
    input  wire [                                           NE-1:0] f_elig,
    input  wire [                                           NE-1:0] f_drain,
    input  wire [                                           NE-1:0] f_free,
    input  wire [                                           NE-1:0] f_reset,
    input  wire [                                           NE-1:0] f_aged,
    // die and channel state
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] d_busy,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] d_offline,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] cs_ctx_busy,
    input  wire [                                       NUM_CH-1:0] op_free,
    input  wire                                                     rep_room,
    input  wire                                                     cfg_enable,
    // suspend controller: requests (sp_res: a resume), their entries, blocks; read waiting
    // (registered; also the sequencers' sd_rd_wait)
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] sp_req,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] sp_res,
    input  wire [                NUM_CH*DIES_PER_CH*$clog2(NE)-1:0] sp_entry,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] sp_no_pe,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] sp_no_age,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] sp_no_op,
    output reg  [                           NUM_CH*DIES_PER_CH-1:0] rd_wait_q,
    // read at a head: an eligible read-queue head, one to leave without an operation included
    // (registered; the resume condition)
    output reg  [                           NUM_CH*DIES_PER_CH-1:0] rd_head_q,
    // pairing: the partner of each queue's head; chaining: dies restricted to chain reads
    input  wire [                NUM_CH*DIES_PER_CH*NQ_PER_DIE-1:0] pr_ok,
    input  wire [     NUM_CH*DIES_PER_CH*NQ_PER_DIE*$clog2(NE)-1:0] pr_e2,
    input  wire [              NUM_CH*DIES_PER_CH*NQ_PER_DIE*2-1:0] pr_pos,
    input  wire [     NUM_CH*DIES_PER_CH*NQ_PER_DIE*$clog2(NE)-1:0] pr_prev,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] pr_hold,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] ch_only,
    input  wire [                NUM_CH*DIES_PER_CH*NQ_PER_DIE-1:0] ch_cls_ok,
    // chaining: the chain read of each die's read queues (entry, behind the head)
    input  wire [              NUM_CH*DIES_PER_CH*2*$clog2(NE)-1:0] ch_e,
    input  wire [                         NUM_CH*DIES_PER_CH*2-1:0] ch_mid,
    // chaining: the successor of each die's read-queue heads (r = 0 host, 1 background)
    input  wire [                         NUM_CH*DIES_PER_CH*2-1:0] cn_v,
    input  wire [              NUM_CH*DIES_PER_CH*2*$clog2(NE)-1:0] cn_e,
    // reads behind a program or erase of their block (bnf_sched_dep): dependency entries, per
    // die the mode, a dependency program staging, the designated entry and its queue class;
    // the queued entries
    input  wire [                                           NE-1:0] dp_dep,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] dp_mode,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] dp_stg,
    input  wire [                           NUM_CH*DIES_PER_CH-1:0] dp_v,
    input  wire [                NUM_CH*DIES_PER_CH*$clog2(NE)-1:0] dp_e,
    input  wire [                         NUM_CH*DIES_PER_CH*2-1:0] dp_cls,
    input  wire [                                           NE-1:0] e_queued,
    // intake order (bnf_sched_age): the aged candidates of every die, and the registered set
    // with, per entry, whether none of that set is older
    output reg  [                                           NE-1:0] ac_d,
    input  wire [                                           NE-1:0] ac_q,
    input  wire [                                           NE-1:0] e_first,
    // decision
    output reg                                                      ex_valid,
    output reg  [          ((NUM_CH > 1) ? $clog2(NUM_CH) : 1)-1:0] ex_ch,
    output reg  [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] ex_ce,
    output reg  [                                              1:0] ex_cls,
    output reg                                                      ex_drain,
    output reg                                                      ex_aux,
    output reg                                                      ex_aux_res,
    output reg  [                                   $clog2(NE)-1:0] ex_entry,
    output reg                                                      ex_pair,
    output reg  [                                   $clog2(NE)-1:0] ex_e2,
    output reg  [                                              1:0] ex_pos,
    output reg  [                                   $clog2(NE)-1:0] ex_prev,
    output reg                                                      ex_cn_v,
    output reg  [                                   $clog2(NE)-1:0] ex_cn_e,
    // the entry leaves its queue from behind the head (a designated dependency entry)
    output reg                                                      ex_mid,
    // the decision on ex_* was carried out: an issue or a leave, not dropped by bnf_sched
    input  wire                                                     ex_pop
);

  `include "bnf_sched_defs.vh"

  localparam integer NDIE = NUM_CH * DIES_PER_CH;
  localparam integer EW = $clog2(NE);
  localparam integer CHW = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer CEW = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer HOLD = 3;
  localparam [EW-1:0] NT_E = NTAGS[EW-1:0];

  `BNF_ELAB_CHECK(g_chk_classes, NQ_PER_DIE == 4)
  `BNF_ELAB_CHECK(g_chk_ch_pow2, (NUM_CH & (NUM_CH - 1)) == 0 && NUM_CH >= 2)
  `BNF_ELAB_CHECK(g_chk_dies_pow2, (DIES_PER_CH & (DIES_PER_CH - 1)) == 0 && DIES_PER_CH >= 2)
  // The die pointer is written two cycles after its channel's pick, before the hold ends.
  `BNF_ELAB_CHECK(g_chk_hold, HOLD >= 2)

  // First set bit of req at or after ptr (round robin); N a power of two.
  function automatic [7:0] f_rr_pick(input [7:0] req, input [2:0] ptr, input integer n);
    integer k;
    reg [2:0] idx;
    reg found;
    begin
      found = 1'b0;
      f_rr_pick = 8'd0;
      for (k = 0; k < 8; k = k + 1) begin
        idx = ptr + k[2:0];
        idx = idx & (n[2:0] - 3'd1);
        if (k < n && !found && req[idx]) begin
          found = 1'b1;
          f_rr_pick = {found, 4'd0, idx};
        end
      end
      f_rr_pick[7] = found;
    end
  endfunction

  // ------------------------------------------------------------------ stage 1: die candidates
  reg [NDIE-1:0] cand_v_q;
  reg [NDIE-1:0] cand_drain_q;
  reg [NDIE*2-1:0] cand_cls_q;
  reg [NDIE*EW-1:0] cand_entry_q;

  reg [NDIE-1:0] cand_v_d;
  reg [NDIE-1:0] cand_drain_d;
  reg [NDIE*2-1:0] cand_cls_d;
  reg [NDIE*EW-1:0] cand_entry_d;
  reg [NDIE-1:0] rd_wait_d;
  reg [NDIE-1:0] rd_head_d;
  // pairing fields of the candidate: partner, its position, the entry before it
  reg [NDIE-1:0] cand_pair_q;
  reg [NDIE*EW-1:0] cand_e2_q;
  reg [NDIE*2-1:0] cand_pos_q;
  reg [NDIE*EW-1:0] cand_prev_q;
  reg [NDIE-1:0] cand_pair_d;
  // chain successor of the candidate (a read-queue head)
  reg [NDIE-1:0] cand_cn_v_q;
  reg [NDIE*EW-1:0] cand_cn_e_q;
  reg [NDIE-1:0] cand_cn_v_d;
  // the candidate is a designated entry behind its queue's head
  reg [NDIE-1:0] cand_mid_q;
  reg [NDIE-1:0] cand_mid_d;

  integer d;
  integer c;
  reg [EW-1:0] h[0:NQ_PER_DIE-1];
  reg [EW-1:0] hx[0:NQ_PER_DIE-1];  // the entry a class would issue (a chain read, else h)
  reg [NQ_PER_DIE-1:0] c_drain;
  reg [NQ_PER_DIE-1:0] c_elig;
  reg [NQ_PER_DIE-1:0] c_aged;
  reg [NQ_PER_DIE-1:0] c_ok;  // classes the die may start now
  reg [NQ_PER_DIE-1:0] c_rdy;  // eligible heads, whatever the suspend state
  reg [NQ_PER_DIE-1:0] c_wait;  // eligible heads that are not to leave without an operation
  reg [1:0] sel_cls;
  reg sel_v;
  reg sel_drain;
  reg rr_first;  // a re-read heads the background-read queue and a first read the host one
  reg [NQ_PER_DIE-1:0] m_elig;  // c_elig, c_aged under the dependency mode
  reg [NQ_PER_DIE-1:0] m_aged;
  reg [NQ_PER_DIE-1:0] h_dep;  // the head is a dependency entry
  reg [EW-1:0] de_e;  // designated dependency entry, its class, state
  reg [1:0] de_cls;
  reg de_q;
  reg de_head;
  reg de_drain;
  reg de_ok;
  reg de_aged;
  reg sel_de;
  // Aging: per class the aged candidate (its entry, whether it is the designated entry), an
  // aged head of an aging class, the registered candidate set agrees, the oldest
  reg [NQ_PER_DIE-1:0] ag_v;
  reg [NQ_PER_DIE-1:0] ag_de;
  reg [NQ_PER_DIE-1:0] ag_first;
  reg ag_any;
  reg ag_ok;
  reg [1:0] ag_cls;
  // the order flags of the heads and of the designated entry, selected from the registered
  // entry numbers in parallel with their eligibility
  reg [NQ_PER_DIE-1:0] ef_h;
  reg [NQ_PER_DIE-1:0] ac_h;
  reg ef_de;
  reg ac_de;

  always @(*) begin
    cand_v_d     = {NDIE{1'b0}};
    cand_drain_d = {NDIE{1'b0}};
    cand_cls_d   = {(NDIE * 2) {1'b0}};
    cand_entry_d = {(NDIE * EW) {1'b0}};
    rd_wait_d    = {NDIE{1'b0}};
    rd_head_d    = {NDIE{1'b0}};
    cand_pair_d  = {NDIE{1'b0}};
    cand_cn_v_d  = {NDIE{1'b0}};
    cand_mid_d   = {NDIE{1'b0}};
    ac_d         = {NE{1'b0}};
    for (d = 0; d < NDIE; d = d + 1) begin
      // A die whose program or erase is suspended starts only reads.
      c_ok         = {NQ_PER_DIE{!sp_no_op[d]}};
      c_ok[CLS_WR] = !sp_no_pe[d] && !sp_no_op[d];
      c_ok[CLS_ER] = !sp_no_pe[d] && !sp_no_op[d];
      // A die with an open cache-read chain takes only its chain reads.
      if (ch_only[d]) c_ok = c_ok & ch_cls_ok[d*NQ_PER_DIE+:NQ_PER_DIE];
      // A write head held for its plane partner's staging is no candidate (pairing hold).
      if (pr_hold[d]) c_ok[CLS_WR] = 1'b0;
      for (c = 0; c < NQ_PER_DIE; c = c + 1) begin
        h[c] = q_head[(d*NQ_PER_DIE+c)*EW+:EW];
        c_drain[c] = q_ne[d*NQ_PER_DIE+c] && f_free[h[c]] &&
            (f_drain[h[c]] || (d_offline[d] && !f_reset[h[c]]));
        c_rdy[c] = q_ne[d*NQ_PER_DIE+c] && f_elig[h[c]];
        c_wait[c] = c_rdy[c] && !c_drain[c];
        c_elig[c] = c_rdy[c] && c_ok[c];
        // After a suspended operation has ended, programs and erases do not age until the
        // reads accepted for the die up to then have been issued (S9); the read classes keep
        // their age.
        c_aged[c] = c_elig[c] && f_aged[h[c]] && (!c[1] || !sp_no_age[d]);
      end
      // Read waiting (S1): an eligible read-queue head that is not to leave without an
      // operation (aborted, or any head of an offline die): a read that has left, or is about
      // to, asks for no suspend and keeps no die suspended.
      rd_wait_d[d] = c_wait[CLS_HRD] || c_wait[CLS_BRD];
      // Read at a head (S4): a head that is to leave counts, since the reads behind it are not
      // seen until it has left; a suspended die is not resumed before then.
      rd_head_d[d] = c_rdy[CLS_HRD] || c_rdy[CLS_BRD];
      // An open chain's read of a read queue may be behind its head: its eligibility is the
      // chain stage's (c_ok carries it), its entry replaces the head's.
      for (c = 0; c < NQ_PER_DIE; c = c + 1) hx[c] = h[c];
      if (ch_only[d]) begin
        c_elig = c_ok & {1'b0, 1'b0, 1'b1, 1'b1};
        c_aged = {NQ_PER_DIE{1'b0}};
        hx[CLS_HRD] = ch_e[(d*2)*EW+:EW];
        hx[CLS_BRD] = ch_e[(d*2+1)*EW+:EW];
      end
      // Dependency mode: of the write and erase classes the die takes only dependency entries
      // (their heads, or the designated entry from behind its head), and a write head that is
      // not one only while a dependency program waits for its staging: the programs staged
      // before it hold the slots it may need. The designated entry is re-checked here against
      // the entry state (it is registered from the cycle before).
      de_e = dp_e[d*EW+:EW];
      de_cls = dp_cls[d*2+:2];
      de_q = dp_v[d] && e_queued[de_e];
      de_head = q_ne[d*NQ_PER_DIE+{30'd0, de_cls}] && (h[de_cls] == de_e);
      de_drain = de_q && !d_busy[d] && f_free[de_e] &&
          (f_drain[de_e] || (d_offline[d] && !f_reset[de_e]));
      de_ok = de_q && f_elig[de_e] && c_ok[de_cls];
      de_aged = de_ok && f_aged[de_e] && !sp_no_age[d];
      h_dep = {NQ_PER_DIE{1'b0}};
      h_dep[CLS_WR] = dp_dep[h[CLS_WR]];
      h_dep[CLS_ER] = dp_dep[h[CLS_ER]];
      m_elig = c_elig;
      m_aged = c_aged;
      m_elig[CLS_WR] = c_elig[CLS_WR] && (h_dep[CLS_WR] || dp_stg[d]);
      m_elig[CLS_ER] = c_elig[CLS_ER] && h_dep[CLS_ER];
      m_aged[CLS_WR] = c_aged[CLS_WR] && h_dep[CLS_WR];
      m_aged[CLS_ER] = c_aged[CLS_ER] && h_dep[CLS_ER];
      sel_de = 1'b0;
      // Re-reads go before first reads: the recovery contexts they serve hold slots, and a
      // first read refused its slots gives its die back for them (rule 5). An open chain takes
      // no re-read.
      rr_first = c_elig[CLS_BRD] && (h[CLS_BRD] >= NT_E) && (h[CLS_HRD] < NT_E) && !ch_only[d];
      // Aged candidates (rule 5): background-read, write and erase heads older than the age
      // limit, in dependency mode the aged dependency head of each of the write and erase
      // classes or else the designated entry if it is aged and of that class; the host-read
      // head takes part in the age order when it is aged too (entries age in the order of
      // their acceptance, so it is then older than every head aged after it), except behind a
      // re-read heading the background-read queue. An open chain has none (C4). The oldest is
      // taken, found from the set that this stage registered in the cycle before
      // (bnf_sched_age): a die whose aged candidates are not all in that set, or none of which
      // is the oldest in it, takes no candidate in this cycle (its candidates changed; the set
      // follows in the next one).
      for (c = 0; c < NQ_PER_DIE; c = c + 1) begin
        ef_h[c] = e_first[h[c]];
        ac_h[c] = ac_q[h[c]];
      end
      ef_de = e_first[de_e];
      ac_de = ac_q[de_e];
      ag_v = c_aged;
      ag_de = {NQ_PER_DIE{1'b0}};
      ag_v[CLS_HRD] = c_aged[CLS_HRD] && !rr_first;
      if (dp_mode[d]) begin
        for (c = {30'd0, CLS_WR}; c <= {30'd0, CLS_ER}; c = c + 1) begin
          ag_v[c]  = m_aged[c] || (de_aged && de_cls == c[1:0]);
          ag_de[c] = !m_aged[c];
        end
      end
      ag_ok = 1'b1;
      for (c = 0; c < NQ_PER_DIE; c = c + 1) begin
        ag_first[c] = ag_v[c] && (ag_de[c] ? ef_de : ef_h[c]);
        if (ag_v[c] && !(ag_de[c] ? ac_de : ac_h[c])) ag_ok = 1'b0;
        if (ag_v[c] && !ag_de[c]) ac_d[h[c]] = 1'b1;
        if (ag_v[c] && ag_de[c]) ac_d[de_e] = 1'b1;
      end
      ag_any = ag_v[CLS_BRD] || ag_v[CLS_WR] || ag_v[CLS_ER];
      ag_ok = ag_ok && (|ag_first);
      ag_cls = ag_first[CLS_HRD] ? CLS_HRD : ag_first[CLS_BRD] ? CLS_BRD :
               ag_first[CLS_WR] ? CLS_WR : CLS_ER;
      sel_v = 1'b0;
      sel_drain = 1'b0;
      sel_cls = CLS_HRD;
      if (|c_drain) begin
        sel_v = 1'b1;
        sel_drain = 1'b1;
        sel_cls   = c_drain[CLS_HRD] ? CLS_HRD : c_drain[CLS_BRD] ? CLS_BRD :
                    c_drain[CLS_WR] ? CLS_WR : CLS_ER;
      end else if (dp_mode[d] && de_drain) begin
        // A designated entry that must leave without an operation (an aborted one leaves
        // from behind its head, or it would wait behind the entries that it holds back).
        sel_v = 1'b1;
        sel_drain = 1'b1;
        sel_de = 1'b1;
        sel_cls = de_cls;
      end else if (!d_busy[d] && !d_offline[d] && dp_mode[d]) begin
        sel_v = (|m_elig) || de_ok;
        if (ag_any) begin
          sel_v   = ag_ok;
          sel_cls = ag_cls;
          sel_de  = ag_de[ag_cls];
        end else if (m_elig[CLS_HRD] && !rr_first) sel_cls = CLS_HRD;
        else if (m_elig[CLS_BRD]) sel_cls = CLS_BRD;
        else if (m_elig[CLS_WR] && h_dep[CLS_WR]) sel_cls = CLS_WR;
        else if (m_elig[CLS_ER]) sel_cls = CLS_ER;
        else if (de_ok) sel_de = 1'b1;
        else sel_cls = CLS_WR;
        if (sel_de) sel_cls = de_cls;
      end else if (!d_busy[d] && !d_offline[d]) begin
        sel_v = |c_elig;
        if (ag_any) begin
          sel_v   = ag_ok;
          sel_cls = ag_cls;
        end else if (c_elig[CLS_HRD] && !rr_first) sel_cls = CLS_HRD;
        else if (c_elig[CLS_BRD]) sel_cls = CLS_BRD;
        else if (c_elig[CLS_WR]) sel_cls = CLS_WR;
        else sel_cls = CLS_ER;
      end else if (!d_busy[d]) begin
        // An offline die takes only a die reset (from the head of its erase and maintenance
        // queue); its other heads leave above.
        sel_v   = c_elig[CLS_ER] && f_reset[h[CLS_ER]];
        sel_cls = CLS_ER;
      end
      cand_v_d[d] = sel_v;
      cand_drain_d[d] = sel_drain;
      cand_cls_d[d*2+:2] = sel_cls;
      cand_entry_d[d*EW+:EW] = sel_de ? de_e : (sel_drain ? h[sel_cls] : hx[sel_cls]);
      // Behind its queue's head: a designated dependency entry, or an open chain's read.
      cand_mid_d[d] = (sel_v && sel_de && !de_head) || (sel_v && !sel_drain && ch_only[d] &&
          !sel_cls[1] && ch_mid[d*2+{31'd0, sel_cls[0]}]);
      // The partner of a queue's result belongs to its head: an entry from behind the head
      // leaves alone.
      cand_pair_d[d] = sel_v && !sel_drain && !cand_mid_d[d] &&
          pr_ok[d*NQ_PER_DIE+{30'd0, sel_cls}];
      cand_cn_v_d[d]         = sel_v && !sel_drain && (sel_cls == CLS_HRD || sel_cls == CLS_BRD) &&
                               cn_v[d*2+{31'd0, sel_cls[0]}];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_v_q    <= {NDIE{1'b0}};
      rd_wait_q   <= {NDIE{1'b0}};
      rd_head_q   <= {NDIE{1'b0}};
      cand_pair_q <= {NDIE{1'b0}};
      cand_cn_v_q <= {NDIE{1'b0}};
      cand_mid_q  <= {NDIE{1'b0}};
    end else begin
      cand_v_q    <= cand_v_d;
      rd_wait_q   <= rd_wait_d;
      rd_head_q   <= rd_head_d;
      cand_pair_q <= cand_pair_d;
      cand_cn_v_q <= cand_cn_v_d;
      cand_mid_q  <= cand_mid_d;
    end
  end

  always @(posedge clk) begin
    cand_drain_q <= cand_drain_d;
    cand_cls_q   <= cand_cls_d;
    cand_entry_q <= cand_entry_d;
    for (d = 0; d < NDIE; d = d + 1) begin
      cand_e2_q[d*EW+:EW]   <= pr_e2[(d*NQ_PER_DIE+{30'd0, cand_cls_d[d*2+:2]})*EW+:EW];
      cand_pos_q[d*2+:2]    <= pr_pos[(d*NQ_PER_DIE+{30'd0, cand_cls_d[d*2+:2]})*2+:2];
      cand_prev_q[d*EW+:EW] <= pr_prev[(d*NQ_PER_DIE+{30'd0, cand_cls_d[d*2+:2]})*EW+:EW];
      cand_cn_e_q[d*EW+:EW] <= cn_e[(d*2+{31'd0, cand_cls_d[d*2]})*EW+:EW];
    end
  end

  // ------------------------------------------------------------------ stage 2: channel picks
  reg [NUM_CH-1:0] pick_v_q;
  reg [NUM_CH-1:0] pick_drain_q;
  reg [NUM_CH-1:0] pick_aux_q;
  reg [NUM_CH-1:0] pick_res_q;
  reg [NUM_CH*CEW-1:0] pick_ce_q;
  reg [NUM_CH*2-1:0] pick_cls_q;
  reg [NUM_CH*EW-1:0] pick_entry_q;
  reg [NUM_CH*CEW-1:0] die_ptr_q;
  reg [NUM_CH*2-1:0] hold_q;
  reg [NUM_CH-1:0] pick_pair_q;
  reg [NUM_CH*EW-1:0] pick_e2_q;
  reg [NUM_CH*2-1:0] pick_pos_q;
  reg [NUM_CH*EW-1:0] pick_prev_q;
  reg [NUM_CH-1:0] pick_cn_v_q;
  reg [NUM_CH*EW-1:0] pick_cn_e_q;
  reg [NUM_CH-1:0] pick_mid_q;

  reg [NUM_CH-1:0] pick_v_d;
  reg [NUM_CH*CEW-1:0] pick_ce_d;
  reg [NUM_CH-1:0] pick_aux_d;
  reg [CEW-1:0] aux_ce;
  reg aux_v;
  reg [7:0] rr_die;
  reg [7:0] die_req;
  reg [2:0] ptr3;
  integer k;

  always @(*) begin
    pick_v_d   = {NUM_CH{1'b0}};
    pick_ce_d  = {(NUM_CH * CEW) {1'b0}};
    pick_aux_d = {NUM_CH{1'b0}};
    for (c = 0; c < NUM_CH; c = c + 1) begin
      // A suspend or resume request goes first (lowest die of the channel).
      aux_v  = 1'b0;
      aux_ce = {CEW{1'b0}};
      for (k = DIES_PER_CH - 1; k >= 0; k = k - 1) begin
        if (sp_req[c*DIES_PER_CH+k] && (cfg_enable || sp_res[c*DIES_PER_CH+k])) begin
          aux_v  = 1'b1;
          aux_ce = k[CEW-1:0];
        end
      end
      die_req = 8'd0;
      // A die whose sequencer context is busy takes no part, so that it cannot hold the
      // channel's pick while another die could go (stage 3 re-checks the context anyway).
      for (k = 0; k < DIES_PER_CH; k = k + 1) begin
        die_req[k] = cand_v_q[c*DIES_PER_CH+k] &&
            (cand_drain_q[c*DIES_PER_CH+k] || !cs_ctx_busy[c*DIES_PER_CH+k]);
      end
      ptr3 = 3'd0;
      ptr3[CEW-1:0] = die_ptr_q[c*CEW+:CEW];
      rr_die = f_rr_pick(die_req, ptr3, DIES_PER_CH);
      pick_v_d[c] = (aux_v || rr_die[7]) && (hold_q[c*2+:2] == 2'd0);
      pick_aux_d[c] = aux_v;
      pick_ce_d[c*CEW+:CEW] = aux_v ? aux_ce : rr_die[CEW-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_v_q <= {NUM_CH{1'b0}};
    end else begin
      pick_v_q <= pick_v_d;
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      pick_ce_q[c*CEW+:CEW] <= pick_ce_d[c*CEW+:CEW];
      pick_aux_q[c] <= pick_aux_d[c];
      for (k = 0; k < DIES_PER_CH; k = k + 1) begin
        if (pick_ce_d[c*CEW+:CEW] == k[CEW-1:0]) begin
          pick_drain_q[c] <= cand_drain_q[c*DIES_PER_CH+k] && !pick_aux_d[c];
          pick_res_q[c] <= sp_res[c*DIES_PER_CH+k];
          pick_cls_q[c*2+:2] <= cand_cls_q[(c*DIES_PER_CH+k)*2+:2];
          pick_entry_q[c*EW+:EW] <= pick_aux_d[c] ? sp_entry[(c*DIES_PER_CH+k)*EW+:EW] :
                                                    cand_entry_q[(c*DIES_PER_CH+k)*EW+:EW];
          pick_pair_q[c] <= cand_pair_q[c*DIES_PER_CH+k] && !pick_aux_d[c];
          pick_e2_q[c*EW+:EW] <= cand_e2_q[(c*DIES_PER_CH+k)*EW+:EW];
          pick_pos_q[c*2+:2] <= cand_pos_q[(c*DIES_PER_CH+k)*2+:2];
          pick_prev_q[c*EW+:EW] <= cand_prev_q[(c*DIES_PER_CH+k)*EW+:EW];
          pick_cn_v_q[c] <= cand_cn_v_q[c*DIES_PER_CH+k] && !pick_aux_d[c];
          pick_cn_e_q[c*EW+:EW] <= cand_cn_e_q[(c*DIES_PER_CH+k)*EW+:EW];
          pick_mid_q[c] <= cand_mid_q[c*DIES_PER_CH+k] && !pick_aux_d[c];
        end
      end
    end
  end

  // ------------------------------------------------------------------ stage 3: one channel
  reg [NUM_CH-1:0] ch_ok;
  reg [7:0] rr_ch;
  reg [7:0] ch_req;
  reg [2:0] chptr3;
  reg [CHW-1:0] ch_ptr_q;
  wire [CHW-1:0] win_ch;
  wire win_v;
  // the decision of the cycle before and whether it was carried out (the die pointer's update)
  reg pop_q;
  reg [CHW-1:0] pop_ch_q;
  reg [CEW-1:0] pop_ce_q;

  always @(*) begin
    ch_req = 8'd0;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      ch_ok[c] = rep_room;
      if (pick_aux_q[c]) begin
        // A suspend or resume needs only the operation register (a resume even while the
        // scheduler is disabled, so that a suspended operation is never left without its end).
        ch_ok[c] = op_free[c] && (cfg_enable || pick_res_q[c]);
      end else if (!pick_drain_q[c]) begin
        ch_ok[c] = 1'b0;
        for (k = 0; k < DIES_PER_CH; k = k + 1) begin
          if (pick_ce_q[c*CEW+:CEW] == k[CEW-1:0]) begin
            ch_ok[c] = op_free[c] && cfg_enable && !cs_ctx_busy[c*DIES_PER_CH+k];
          end
        end
      end
      ch_req[c] = pick_v_q[c] && ch_ok[c] && (hold_q[c*2+:2] == 2'd0);
    end
    chptr3 = 3'd0;
    chptr3[CHW-1:0] = ch_ptr_q;
    rr_ch = f_rr_pick(ch_req, chptr3, NUM_CH);
  end

  assign win_v  = rr_ch[7];
  assign win_ch = rr_ch[CHW-1:0];

  // Round-robin pointers and channel holds are control state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_ptr_q  <= {CHW{1'b0}};
      die_ptr_q <= {(NUM_CH * CEW) {1'b0}};
      ex_valid  <= 1'b0;
      pop_q     <= 1'b0;
    end else begin
      ex_valid <= win_v;
      if (win_v) begin
        ch_ptr_q <= win_ch + 1'b1;
      end
      // The die round robin moves only past a die whose queued operation was issued or whose
      // head left (not for a suspend or resume, nor for a decision that bnf_sched drops after
      // an abort or an insertion: that die keeps its turn). ex_pop is registered first, so the
      // pointer is written from flops, two cycles after the pick, while the channel is held.
      pop_q <= ex_pop;
      if (pop_q) begin
        die_ptr_q[pop_ch_q*CEW+:CEW] <= pop_ce_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ex_valid) begin
      pop_ch_q <= ex_ch;
      pop_ce_q <= ex_ce;
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_hold
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_q[gc*2+:2] <= 2'd0;
        end else if (win_v && win_ch == gc[CHW-1:0]) begin
          hold_q[gc*2+:2] <= HOLD[1:0];
        end else if (hold_q[gc*2+:2] != 2'd0) begin
          hold_q[gc*2+:2] <= hold_q[gc*2+:2] - 2'd1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (win_v) begin
      ex_ch    <= win_ch;
      ex_ce    <= pick_ce_q[win_ch*CEW+:CEW];
      ex_cls   <= pick_cls_q[win_ch*2+:2];
      ex_drain <= pick_drain_q[win_ch];
      ex_aux <= pick_aux_q[win_ch];
      ex_aux_res <= pick_res_q[win_ch];
      ex_entry <= pick_entry_q[win_ch*EW+:EW];
      ex_pair <= pick_pair_q[win_ch] && !pick_drain_q[win_ch];
      ex_e2 <= pick_e2_q[win_ch*EW+:EW];
      ex_pos <= pick_pos_q[win_ch*2+:2];
      ex_prev <= pick_prev_q[win_ch*EW+:EW];
      ex_cn_v <= pick_cn_v_q[win_ch] && !pick_drain_q[win_ch];
      ex_cn_e <= pick_cn_e_q[win_ch*EW+:EW];
      ex_mid <= pick_mid_q[win_ch];
    end
  end

  // High bits of the round-robin results and of the function's index are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, rr_die, rr_ch};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
