// bnf_sched_chain: cache-read chaining of the die scheduler (the Die scheduler page, "Cache-read
// chaining").
//
// Function: follows the window of each read queue (positions 0 to 3: the head, then the first
//   reads behind it, behind the re-reads that lead the queue when its head is one; each one
//   stage after the one before) and registers per die the chain read of each read queue on the
//   open chain's plane (the first eligible chainable read, behind the head only if it passes no
//   aged entry or is the named successor; with none in the windows, the named successor found
//   by its entry state: a re-read queued in front of a first-read head moves it back by one,
//   out of the window from position 3), the successor of the read each queue would issue (the
//   first other chainable read of the die's window on its plane, not aborted, eligible or
//   waiting only for it, passing no aged entry, and for a host read only the background-read
//   head while that is an eligible aged read) and whether a write or erase head is due by
//   aging; keeps per die the chain state (open, plane, named successor); restricts a die with
//   an open chain to its chain reads (ch_only, ch_cls_ok, ch_e, ch_mid); at each issue sets the
//   read's cache field and the successor row of the operation register.
// Latency: window positions follow a queue change within three cycles and are not used until
//   then (a die with an open chain takes nothing meanwhile); the per-die registers lag them by
//   one cycle; the successors reach the decision through the pick stages with the candidate.
// Handshakes: none.
`include "bnf_assert.vh"

module bnf_sched_chain #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer NRR         = 16
) (
    // clock and reset
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire                                                 cfg_cache_en,
    // accepted command: its no-cache flag
    input  wire                                                 acc_cmd,
    input  wire [                         $clog2(NUM_TAGS)-1:0] qm_cmd_tag,
    input  wire                                                 qm_cmd_nocache,
    // queues (q = die * 4 + class) and window position 1 of each
    input  wire [                     NUM_CH*DIES_PER_CH*4-1:0] q_ne,
    input  wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] q_head,
    input  wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] q_tail,
    input  wire [      (NUM_TAGS+NRR)*$clog2(NUM_TAGS+NRR)-1:0] e_next,
    input  wire [                     NUM_CH*DIES_PER_CH*4-1:0] w1_v,
    input  wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] w1_e,
    // an entry was inserted behind the head of the queue in the cycle before
    input  wire [                     NUM_CH*DIES_PER_CH*4-1:0] q_mins,
    // entries
    input  wire [                             NUM_TAGS+NRR-1:0] e_valid,
    input  wire [                         (NUM_TAGS+NRR)*4-1:0] e_kind,
    input  wire [                        (NUM_TAGS+NRR)*20-1:0] e_row,
    input  wire [                             NUM_TAGS+NRR-1:0] f_elig,
    input  wire [                             NUM_TAGS+NRR-1:0] e_aged,
    input  wire [                             NUM_TAGS+NRR-1:0] e_abort,
    input  wire [                             NUM_TAGS+NRR-1:0] e_queued,
    input  wire [                         (NUM_TAGS+NRR)*2-1:0] e_cls,
    input  wire [(NUM_TAGS+NRR)*$clog2(NUM_CH*DIES_PER_CH)-1:0] e_die,
    input  wire [      (NUM_TAGS+NRR)*$clog2(NUM_TAGS+NRR)-1:0] e_succ,
    input  wire [                             NUM_TAGS+NRR-1:0] e_succ_rar,
    // die state
    input  wire [                       NUM_CH*DIES_PER_CH-1:0] sp_no_pe,
    input  wire [                       NUM_CH*DIES_PER_CH-1:0] sp_no_age,
    input  wire [                       NUM_CH*DIES_PER_CH-1:0] d_offline,
    // a requeue done (a read that gave its die back) of die dn_die
    input  wire                                                 dn_rq,
    input  wire [               $clog2(NUM_CH*DIES_PER_CH)-1:0] dn_die,
    // candidate restriction of dies with an open chain
    output wire [                       NUM_CH*DIES_PER_CH-1:0] ch_open,
    output wire [                       NUM_CH*DIES_PER_CH-1:0] ch_only,
    output wire [                     NUM_CH*DIES_PER_CH*4-1:0] ch_cls_ok,
    // the chain read of each die's read queues (r = 0 host, 1 background): entry, behind the
    // head
    output wire [NUM_CH*DIES_PER_CH*2*$clog2(NUM_TAGS+NRR)-1:0] ch_e,
    output wire [                     NUM_CH*DIES_PER_CH*2-1:0] ch_mid,
    // successor of each die's read-queue heads (r = 0 host, 1 background), to the pick stages
    output wire [                     NUM_CH*DIES_PER_CH*2-1:0] cn_v,
    output wire [NUM_CH*DIES_PER_CH*2*$clog2(NUM_TAGS+NRR)-1:0] cn_e,
    // the decision: an issue (ex_issue), an entry leaving queue {ex_die, ex_cls} from its head
    // or from behind it (ex_pop), or any operation register load (ex_load)
    input  wire                                                 ex_issue,
    input  wire                                                 ex_pop,
    input  wire                                                 ex_load,
    input  wire                                                 ex_pair,
    input  wire [      ((NUM_CH > 1) ? $clog2(NUM_CH) : 1)-1:0] ex_ch,
    input  wire [               $clog2(NUM_CH*DIES_PER_CH)-1:0] ex_die,
    input  wire [                                          1:0] ex_cls,
    input  wire [                     $clog2(NUM_TAGS+NRR)-1:0] ex_entry,
    // the successor found with the decided candidate
    input  wire                                                 ex_cn_v,
    input  wire [                     $clog2(NUM_TAGS+NRR)-1:0] ex_cn_e,
    // cache field and successor row of the operation registers
    output reg  [                                 NUM_CH*2-1:0] sd_op_cache,
    output reg  [                                NUM_CH*20-1:0] sd_op_nrow,
    output reg  [                                   NUM_CH-1:0] sd_op_nrow_vld
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NDIE = NUM_CH * DIES_PER_CH;
  localparam integer NE = NUM_TAGS + NRR;
  localparam integer EW = $clog2(NE);
  localparam integer CHW = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer DW = $clog2(NDIE);
  // class numbers as queue offsets
  localparam integer QHRD = {30'd0, CLS_HRD};
  localparam integer QBRD = {30'd0, CLS_BRD};
  localparam integer QWR = {30'd0, CLS_WR};
  localparam integer QER = {30'd0, CLS_ER};

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && (NUM_TAGS & (NUM_TAGS - 1)) == 0)

  // ============================================================================================
  // No-cache flag of each tag, written when the command is accepted; chainable entries
  // ============================================================================================
  reg [NUM_TAGS-1:0] nc_q;

  always @(posedge clk) begin
    if (acc_cmd) nc_q[qm_cmd_tag] <= qm_cmd_nocache;
  end

  // An aborted head still counts as a chain head (it leaves first, as a drain, and the channel
  // hold covers the cycles until the one behind it is registered); an aborted entry is no
  // successor.
  wire [NE-1:0] e_chn;
  wire [NE-1:0] e_chs;  // chainable successor: not aborted
  genvar ge;
  generate
    for (ge = 0; ge < NE; ge = ge + 1) begin : g_chn
      if (ge < NUM_TAGS) begin : g_tag
        assign e_chn[ge] = e_valid[ge] && !nc_q[ge] && (e_kind[ge*4+:4] == OPK_READ);
      end else begin : g_rr
        assign e_chn[ge] = 1'b0;
      end
    end
  endgenerate
  assign e_chs = e_chn & ~e_abort;

  // Chain state per die: open, and the plane of the chain
  reg [NDIE-1:0] open_q;
  reg [NDIE-1:0] plane_q;

  // ============================================================================================
  // Window of each read queue (positions 0 to WIN - 1): the head, position 1 from the head's
  // next pointer (w1; in a queue led by re-reads, from the last of them, so the window holds
  // the head and the first reads behind it), positions 2 and 3 one register stage each behind
  // it. A position is valid when the entry before it was not the tail when its next pointer
  // was read. A pop, an unlink from the middle, an insertion behind the head (a re-read behind
  // the re-reads that lead the queue, a requeued read behind them) or a head change of the
  // queue makes the positions behind the head stale until the stages have followed it: they
  // are not used in the cycle of the event and in the SETTLE cycles after it (quiet).
  // ============================================================================================
  localparam integer WIN = 4;
  localparam integer NRQ = NDIE * 2;  // read queues: [2d + r], r = 0 host, 1 background
  localparam [1:0] SETTLE = 2'd3;

  wire [NRQ*WIN-1:0] wv;  // [(2d + r) * WIN + k]: position k holds an entry
  wire [NRQ*WIN*EW-1:0] we;  // its entry
  wire [NRQ-1:0] quiet;

  genvar gr;
  generate
    for (gr = 0; gr < NRQ; gr = gr + 1) begin : g_rq
      // queue index: die * 4 + class
      localparam integer QI = (gr / 2) * 4 + (((gr % 2) == 0) ? QHRD : QBRD);
      localparam [$clog2(NDIE)+1:0] QIV = QI[$clog2(NDIE)+1:0];
      wire [EW-1:0] hd = q_head[QI*EW+:EW];
      wire [EW-1:0] tl = q_tail[QI*EW+:EW];
      wire ne = q_ne[QI];
      wire v1 = w1_v[QI];
      wire [EW-1:0] p1 = w1_e[QI*EW+:EW];
      reg [EW-1:0] p2_q;
      reg [EW-1:0] p3_q;
      reg v2_q;
      reg v3_q;
      reg [EW-1:0] ph_q;
      reg pn_q;
      reg [1:0] st_q;
      wire ev_x = ex_pop && ({ex_die, ex_cls} == QIV);
      wire ev = ev_x || q_mins[QI] || (ne != pn_q) || (ne && hd != ph_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          v2_q <= 1'b0;
          v3_q <= 1'b0;
          pn_q <= 1'b0;
          ph_q <= {EW{1'b0}};
          st_q <= 2'd0;
        end else begin
          v2_q <= v1 && (p1 != tl);
          v3_q <= v2_q && (p2_q != tl);
          pn_q <= ne;
          ph_q <= hd;
          if (ev) st_q <= SETTLE;
          else if (st_q != 2'd0) st_q <= st_q - 2'd1;
        end
      end

      always @(posedge clk) begin
        p2_q <= e_next[p1*EW+:EW];
        p3_q <= e_next[p2_q*EW+:EW];
      end

      assign quiet[gr] = !ev && (st_q == 2'd0);
      assign wv[gr*WIN+:WIN] = {v3_q, v2_q, v1, ne};
      assign we[gr*WIN*EW+:WIN*EW] = {p3_q, p2_q, p1, hd};
    end
  endgenerate

  // ============================================================================================
  // Per die: the chain read of each read queue on the open chain's plane, the read each queue
  // would issue (its chain read while a chain is open, else its head), that read's successor,
  // and whether a write or erase head is due by aging. Order of the window slots (C2, C4):
  // host-read positions 0 to 3, then background-read positions 0 to 3.
  // A slot may be taken from behind other entries (C2) only while none of the entries it would
  // pass is aged (older than cfg_age_limit): the entries ahead of it in its queue and, for a
  // background read, the host-read head. That bounds the time a read is passed by the chain.
  // ============================================================================================
  reg [NDIE*2-1:0] cr_q;  // [2d + r]: queue r has a chain read on the open chain's plane
  reg [NDIE*2*EW-1:0] cr_e_q;  // its entry
  reg [NDIE*2-1:0] cr_mid_q;  // it is behind the head
  reg [NDIE*2-1:0] succ_q;  // the read queue r would issue has a successor
  reg [NDIE*2*EW-1:0] succ_e_q;  // the successor's entry
  reg [NDIE-1:0] due_q;  // a write or erase head is eligible and aged
  reg [NDIE*EW-1:0] nm_q;  // the successor named at the die's last chained read
  reg [NDIE-1:0] nmb_q;  // the background-read queue's chain read is that successor and aged

  integer dd;
  integer r;
  integer s;
  integer k;
  integer j;
  reg [EW-1:0] sl_e[0:2*WIN-1];  // window slots of one die: s * WIN + k
  reg sl_v[0:2*WIN-1];
  reg sl_ag[0:2*WIN-1];  // the slot's entry is aged
  reg sl_pl[0:2*WIN-1];  // its plane
  reg sl_rar[0:2*WIN-1];  // its successor link is a read-after-read link
  reg [EW-1:0] sl_sc[0:2*WIN-1];  // its successor link
  reg [1:0] cr_k[0:1];  // position of each queue's chain read
  reg [NDIE*2-1:0] cr_d;
  reg [NDIE*2*EW-1:0] cr_e_d;
  reg [NDIE*2-1:0] cr_mid_d;
  reg [NDIE*2-1:0] succ_d;
  reg [NDIE*2*EW-1:0] succ_e_d;
  reg [NDIE-1:0] due_d;
  reg [NDIE-1:0] nmb_d;
  reg brd_ag;  // the background-read head is an eligible aged read
  reg found;
  reg pass_ag;  // an aged entry would be passed
  reg ok;
  integer xs;  // the slot of the read queue r would issue
  reg xv;
  reg xp;  // its plane
  reg x_rar;  // its successor link is a read-after-read link
  reg [EW-1:0] x_succ;
  reg [EW-1:0] y;

  always @(*) begin
    cr_d     = {(NDIE * 2) {1'b0}};
    cr_e_d   = {(NDIE * 2 * EW) {1'b0}};
    cr_mid_d = {(NDIE * 2) {1'b0}};
    succ_d   = {(NDIE * 2) {1'b0}};
    succ_e_d = {(NDIE * 2 * EW) {1'b0}};
    due_d    = {NDIE{1'b0}};
    nmb_d    = {NDIE{1'b0}};
    for (dd = 0; dd < NDIE; dd = dd + 1) begin
      for (s = 0; s < 2; s = s + 1) begin
        for (k = 0; k < WIN; k = k + 1) begin
          sl_e[s*WIN+k]   = we[((dd*2+s)*WIN+k)*EW+:EW];
          // positions behind the head only while the queue is quiet
          sl_v[s*WIN+k]   = wv[(dd*2+s)*WIN+k] && (k == 0 || quiet[dd*2+s]);
          sl_ag[s*WIN+k]  = e_aged[sl_e[s*WIN+k]];
          sl_pl[s*WIN+k]  = e_row[sl_e[s*WIN+k]*20+8];
          sl_rar[s*WIN+k] = e_succ_rar[sl_e[s*WIN+k]];
          sl_sc[s*WIN+k]  = e_succ[sl_e[s*WIN+k]*EW+:EW];
        end
      end
      // Chain reads (C4): the first eligible chainable read of the queue on the chain's plane
      // (an aborted head still counts: it leaves first, as a drain); behind the head only a
      // read that is not aborted and passes no aged entry, or the named successor.
      for (r = 0; r < 2; r = r + 1) begin
        found   = 1'b0;
        cr_k[r] = 2'd0;
        pass_ag = (r == 1) && sl_v[0] && sl_ag[0];
        for (k = 0; k < WIN; k = k + 1) begin
          y = sl_e[r*WIN+k];
          ok = sl_v[r*WIN+k] && e_chn[y] && f_elig[y] && (sl_pl[r*WIN+k] == plane_q[dd]) &&
              (k == 0 || (e_chs[y] && (!pass_ag || y == nm_q[dd*EW+:EW])));
          if (ok && !found) begin
            found = 1'b1;
            cr_k[r] = k[1:0];
            cr_d[dd*2+r] = 1'b1;
            cr_e_d[(dd*2+r)*EW+:EW] = y;
            cr_mid_d[dd*2+r] = (k != 0);
          end
          if (sl_v[r*WIN+k] && sl_ag[r*WIN+k]) pass_ag = 1'b1;
        end
      end
      // The background-read queue's chain read is the successor named for the read on the die
      // and is aged: it goes before the host-read queue's chain read (rule 5), which may be a
      // younger read.
      nmb_d[dd] = cr_d[dd*2+1] && (cr_e_d[(dd*2+1)*EW+:EW] == nm_q[dd*EW+:EW]) &&
          sl_ag[WIN+{30'd0, cr_k[1]}];
      // An eligible aged background-read head is passed by no host read (rule 5): while it
      // waits, the successor of a read is that head or nothing.
      brd_ag = sl_v[WIN] && sl_ag[WIN] && f_elig[sl_e[WIN]];
      // The read each queue would issue and its successor (C2): the first slot, other than
      // that read's, holding a chainable read that is not aborted, on its plane, eligible or
      // waiting only for it (its read-after-read link), and passing no aged entry but it. The
      // read's fields are taken by its slot (an entry is in one slot at most), so no entry
      // select follows another.
      for (r = 0; r < 2; r = r + 1) begin
        if (open_q[dd]) begin
          xv = cr_d[dd*2+r];
          xs = r * WIN + {30'd0, cr_k[r]};
        end else begin
          xv = sl_v[r*WIN] && e_chn[sl_e[r*WIN]] && f_elig[sl_e[r*WIN]];
          xs = r * WIN;
        end
        xp     = sl_pl[xs];
        x_rar  = sl_rar[xs];
        x_succ = sl_sc[xs];
        found  = 1'b0;
        for (s = 0; s < 2; s = s + 1) begin
          pass_ag = (s == 1) ? (sl_v[0] && sl_ag[0] && (xs != 0)) : (brd_ag && (xs != WIN));
          for (j = 0; j < WIN; j = j + 1) begin
            y = sl_e[s*WIN+j];
            ok = xv && sl_v[s*WIN+j] && (s * WIN + j != xs) && e_chs[y] &&
                (sl_pl[s*WIN+j] == xp) && (f_elig[y] || (x_rar && x_succ == y)) && !pass_ag;
            if (ok && !found) begin
              found = 1'b1;
              succ_d[dd*2+r] = 1'b1;
              succ_e_d[(dd*2+r)*EW+:EW] = y;
            end
            if (sl_v[s*WIN+j] && sl_ag[s*WIN+j] && (s * WIN + j != xs)) pass_ag = 1'b1;
          end
        end
      end
      // The named successor wherever it is in its read queue (C4). Entries ahead of it leave,
      // and the window skips the re-reads behind a queue's head, but the first re-read queued
      // in front of a first-read head (R8) moves the entries behind it back by one, so a named
      // successor at position 3 of the other read queue than the read on the die leaves the
      // window. With no chain read in either window it is found by its own state (queued in a
      // read queue of the die, chainable, not aborted, eligible, on the chain's plane) and is
      // the chain read of its queue, behind the head unless it is the head, with no successor:
      // it goes as CACHE_LAST, which closes the chain before the re-reads. Found after the
      // successor search, so that search never takes it as the read a queue would issue; its
      // index is a register (nm_q), so its selects come from flops as the window's do.
      y = nm_q[dd*EW+:EW];
      r = {31'd0, e_cls[y*2]};
      if (open_q[dd] && !cr_d[dd*2] && !cr_d[dd*2+1] && e_queued[y] && !e_cls[y*2+1] &&
          (e_die[y*DW+:DW] == dd[DW-1:0]) && e_chs[y] && f_elig[y] &&
          (e_row[y*20+8] == plane_q[dd])) begin
        cr_d[dd*2+r] = 1'b1;
        cr_e_d[(dd*2+r)*EW+:EW] = y;
        cr_mid_d[dd*2+r] = !(q_ne[dd*4+r] && q_head[(dd*4+r)*EW+:EW] == y);
      end
      due_d[dd] = !sp_no_age[dd] &&
          ((q_ne[dd*4+QWR] && f_elig[q_head[(dd*4+QWR)*EW+:EW]] &&
            e_aged[q_head[(dd*4+QWR)*EW+:EW]]) ||
           (q_ne[dd*4+QER] && f_elig[q_head[(dd*4+QER)*EW+:EW]] &&
            e_aged[q_head[(dd*4+QER)*EW+:EW]]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_q     <= {(NDIE * 2) {1'b0}};
      cr_mid_q <= {(NDIE * 2) {1'b0}};
      succ_q   <= {(NDIE * 2) {1'b0}};
      due_q    <= {NDIE{1'b0}};
      nmb_q    <= {NDIE{1'b0}};
    end else begin
      cr_q     <= cr_d;
      cr_mid_q <= cr_mid_d;
      succ_q   <= succ_d;
      due_q    <= due_d;
      nmb_q    <= nmb_d;
    end
  end

  always @(posedge clk) begin
    cr_e_q   <= cr_e_d;
    succ_e_q <= succ_e_d;
  end

  // An open chain takes only its chain reads; while a read queue of the die settles it takes
  // nothing (the chain read may be behind the head), and with no chain read left (an aborted
  // successor) the die goes on as usual. A queue event of the current cycle voids the
  // registered results of the die (they were computed before it).
  genvar gd;
  generate
    for (gd = 0; gd < NDIE; gd = gd + 1) begin : g_die
      wire qt = quiet[gd*2] && quiet[gd*2+1];
      wire ok_h = qt && cr_q[gd*2] && !nmb_q[gd];
      wire ok_b = qt && cr_q[gd*2+1];
      assign ch_only[gd] = open_q[gd] && (ok_h || ok_b || !qt);
      assign ch_cls_ok[gd*4+:4] = {2'b00, ok_b, ok_h};
      assign cn_v[gd*2+:2] = qt ? succ_q[gd*2+:2] : 2'b00;
    end
  endgenerate

  assign ch_open = open_q;
  assign cn_e    = succ_e_q;
  assign ch_e    = cr_e_q;
  assign ch_mid  = cr_mid_q;

  // ============================================================================================
  // The decision: cache field and chain state of the issued read
  // ============================================================================================
  wire ex_rd = e_chn[ex_entry] && !ex_pair && (ex_cls == CLS_HRD || ex_cls == CLS_BRD);
  wire ex_plane = e_row[ex_entry*20+8];
  // The successor came with the candidate through the pick stages (consistent with ex_entry).
  wire ex_cont = ex_cn_v && !due_q[ex_die];
  wire ex_open = open_q[ex_die];
  wire ex_onp = ex_plane == plane_q[ex_die];
  reg [1:0] ex_cache;
  reg ex_open_d;

  always @(*) begin
    ex_cache  = CACHE_NONE;
    ex_open_d = 1'b0;
    if (ex_open && ex_rd && ex_onp) begin
      ex_cache  = ex_cont ? CACHE_NEXT : CACHE_LAST;
      ex_open_d = ex_cont;
    end else if (!ex_open && ex_rd && cfg_cache_en && !sp_no_pe[ex_die] && ex_cont) begin
      ex_cache  = CACHE_FIRST;
      ex_open_d = 1'b1;
    end
  end

  integer d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {NDIE{1'b0}};
    end else begin
      for (d = 0; d < NDIE; d = d + 1) begin
        // The sequencer's die reset of an offline die closed the die's chain. A chained read
        // that gave its die back closes it too: the re-read it gave the die back for cannot
        // chain, and the sequencer closes its own chain (3Fh) before that re-read.
        if (d_offline[d]) open_q[d] <= 1'b0;
        else if (dn_rq && dn_die == d[$clog2(NDIE)-1:0]) open_q[d] <= 1'b0;
        else if (ex_issue && ex_die == d[$clog2(NDIE)-1:0]) open_q[d] <= ex_open_d;
      end
    end
  end

  // The plane of a chain, and the successor named at each chained read: the chain read that
  // C4 takes next may be behind an aged entry only when it is the named one.
  always @(posedge clk) begin
    if (ex_issue && ex_cache == CACHE_FIRST) plane_q[ex_die] <= ex_plane;
    if (ex_issue && ex_open_d) nm_q[ex_die*EW+:EW] <= ex_cn_e;
  end

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_op_cache    <= {NUM_CH{CACHE_NONE}};
      sd_op_nrow_vld <= {NUM_CH{1'b0}};
    end else begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (ex_load && ex_ch == c[CHW-1:0]) begin
          sd_op_cache[c*2+:2] <= ex_issue ? ex_cache : CACHE_NONE;
          sd_op_nrow_vld[c]   <= ex_issue && (ex_cache == CACHE_FIRST || ex_cache == CACHE_NEXT);
        end
      end
    end
  end

  // Successor row: a hint for the sequencer's read-ahead (the Die scheduler page, C8)
  always @(posedge clk) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (ex_load && ex_ch == c[CHW-1:0]) sd_op_nrow[c*20+:20] <= e_row[ex_cn_e*20+:20];
    end
  end

  // Re-reads never chain, and the write and erase queues have no window use here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, e_valid, e_kind, q_tail, w1_v, w1_e};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
