// bnf_sched_pair_walk: the window walker of one channel for multi-plane pairing (the Die
// scheduler page, "Multi-plane pairing", P1).
//
// Function: takes one of the channel's NQC queues per cycle (a dirty queue by round robin, else
//   the next queue of a plain round robin), reads its head and tail, follows its next pointers
//   one window position per stage while it registers the fields of the head and of each
//   position, compares them (P2, P3, and the waiting partner: a program still being staged,
//   P7, else an entry that waits for its predecessor's array operation) and writes the queue's
//   result registers. A queue is dirty from a change of its head or of its non-empty bit, a
//   change of its tail while its result is not of a full window, or a wake request; a head
//   change (or an entry unlinked from behind the head) cancels the walks of the queue in
//   flight and clears its result.
// Latency: a queue chosen in cycle t (dirty from cycle t - 1) has its head read in t + 1 and its
//   result written at the end of cycle t + PAIR_WIN + 2; changes are seen one cycle after the
//   queue registers update.
// Handshakes: none. r_v and r_head qualify the result: it belongs to head r_head, and the user
//   re-checks that r_head is the current head.
`include "bnf_assert.vh"

module bnf_sched_pair_walk #(
    parameter integer NQC      = 16,  // queues of the channel: 4 per die
    parameter integer NE       = 80,  // entries
    parameter integer NUM_TAGS = 64,
    parameter integer PAIR_WIN = 4
) (
    // clock and reset
    input  wire                      clk,
    input  wire                      rst_n,
    // the channel's queues (local queue i = die of the channel * 4 + class)
    input  wire [           NQC-1:0] q_ne,
    input  wire [NQC*$clog2(NE)-1:0] q_head,
    input  wire [NQC*$clog2(NE)-1:0] q_tail,
    // an entry left from behind the head in the cycle before: void as a head change
    input  wire [           NQC-1:0] q_mchg,
    // next pointers and the fields of every entry
    input  wire [ NE*$clog2(NE)-1:0] e_next,
    input  wire [          NE*4-1:0] e_kind,
    input  wire [         NE*20-1:0] e_row,
    input  wire [          NE*4-1:0] e_cwc,
    input  wire [          NE*2-1:0] e_code,
    input  wire [            NE-1:0] e_pk,
    input  wire [            NE-1:0] f_elig,
    input  wire [            NE-1:0] f_stg_wait,
    input  wire [            NE-1:0] f_pred_wait,
    // walk request: the waiting partner of a queue's result has become eligible
    input  wire [           NQC-1:0] wake,
    // result per queue: valid, the head it belongs to, a partner (P3) or a waiting partner
    // (P7, or waiting for its predecessor) with its position and the entry before it, the
    // entry at position 1
    output wire [           NQC-1:0] r_v,
    output wire [NQC*$clog2(NE)-1:0] r_head,
    output wire [           NQC-1:0] r_pr,
    output wire [           NQC-1:0] r_pw,
    output wire [         NQC*2-1:0] r_pos,
    output wire [NQC*$clog2(NE)-1:0] r_e2,
    output wire [NQC*$clog2(NE)-1:0] r_prev,
    output wire [           NQC-1:0] r_w1v,
    output wire [NQC*$clog2(NE)-1:0] r_w1e
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EW = $clog2(NE);
  localparam integer QIW = $clog2(NQC);
  localparam integer W = PAIR_WIN;
  // Registered fields of one entry (bit offsets): eligible, pairable (tag entry, no no-pair
  // flag), staging incomplete (f_stg_wait), codeword count, code, page, plane, kind, waiting
  // for its predecessor (f_pred_wait)
  localparam integer F_ELIG = 0;
  localparam integer F_PK = 1;
  localparam integer F_STGW = 2;
  localparam integer F_CWC = 3;
  localparam integer F_CODE = 7;
  localparam integer F_PAGE = 9;
  localparam integer F_PLANE = 17;
  localparam integer F_KIND = 18;
  localparam integer F_PRW = 22;
  localparam integer FW = 23;

  `BNF_ELAB_CHECK(g_chk_win, PAIR_WIN >= 2 && PAIR_WIN <= 4)
  `BNF_ELAB_CHECK(g_chk_nqc, NQC >= 4 && (NQC & (NQC - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS < NE)

  // Fields of entry x, as the stages register them
  function automatic [FW-1:0] f_fields(input [EW-1:0] x);
    begin
      f_fields = {
        f_pred_wait[x],
        e_kind[x*4+:4],
        e_row[x*20+8],
        e_row[x*20+:8],
        e_code[x*2+:2],
        e_cwc[x*4+:4],
        f_stg_wait[x],
        e_pk[x],
        f_elig[x]
      };
    end
  endfunction

  // ============================================================================================
  // Changes seen from the queue registers, one cycle after their update
  // ============================================================================================
  reg  [   NQC-1:0] pn_q;  // non-empty bit of the cycle before
  reg  [NQC*EW-1:0] ph_q;  // head of the cycle before
  reg  [NQC*EW-1:0] pt_q;  // tail of the cycle before
  wire [   NQC-1:0] chg;  // the head (or the non-empty bit) has changed: results are void
  wire [   NQC-1:0] grow;  // the tail has moved behind a window that was not full
  reg  [   NQC-1:0] res_v_q;
  reg  [   NQC-1:0] res_full_q;

  genvar gi;
  generate
    for (gi = 0; gi < NQC; gi = gi + 1) begin : g_chg
      assign chg[gi] = (q_ne[gi] != pn_q[gi]) || q_mchg[gi] ||
          (q_ne[gi] && (q_head[gi*EW+:EW] != ph_q[gi*EW+:EW]));
      assign grow[gi] = (q_tail[gi*EW+:EW] != pt_q[gi*EW+:EW]) && !(res_v_q[gi] && res_full_q[gi]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_q <= {NQC{1'b0}};
      ph_q <= {(NQC * EW) {1'b0}};
      pt_q <= {(NQC * EW) {1'b0}};
    end else begin
      pn_q <= q_ne;
      ph_q <= q_head;
      pt_q <= q_tail;
    end
  end

  // ============================================================================================
  // Choice of the next queue: dirty queues by round robin, else a plain round robin
  // ============================================================================================
  reg  [NQC-1:0] dirty_q;
  reg            a_v_q;  // a queue is chosen for the head read of this cycle
  reg  [QIW-1:0] a_i_q;
  reg  [QIW-1:0] rr_q;
  wire [NQC-1:0] a_hot = a_v_q ? ({{(NQC - 1) {1'b0}}, 1'b1} << a_i_q) : {NQC{1'b0}};
  // The queue whose head is read this cycle is dirty until the end of the cycle; it is not
  // chosen again for the next one.
  wire [NQC-1:0] dreq = dirty_q & ~a_hot;
  wire [NQC-1:0] dgnt;
  wire [QIW-1:0] dgnt_idx;

  bnf_arb_rr #(
      .N(NQC)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (dreq),
      .gnt    (dgnt),
      .gnt_idx(dgnt_idx),
      .adv    (1'b1)
  );

  // A walk covers every change seen up to the cycle of its head read: that cycle clears the
  // dirty bit, and a change seen in it does not set it again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= {NQC{1'b0}};
      a_v_q   <= 1'b0;
      a_i_q   <= {QIW{1'b0}};
      rr_q    <= {QIW{1'b0}};
    end else begin
      dirty_q <= (dirty_q | chg | grow | wake) & ~a_hot;
      a_v_q   <= 1'b1;
      if (|dreq) begin
        a_i_q <= dgnt_idx;
      end else begin
        a_i_q <= rr_q;
        rr_q  <= rr_q + 1'b1;
      end
    end
  end

  // ============================================================================================
  // Walk: stage 0 reads the head and the tail; stage k (1 .. W) registers the fields of the
  // entry at position k - 1 and, below W, reads its next pointer into position k, valid while
  // the entry it was read from was not the tail. A head change of the queue cancels the walk.
  // ============================================================================================
  genvar gk;
  genvar gj;
  generate
    for (gk = 0; gk <= W; gk = gk + 1) begin : g_st
      // Each stage carries the whole window: the positions it has not reached yet hold zeros
      // and are not read.
      /* verilator lint_off UNUSEDSIGNAL */
      reg             v;  // the walk is valid
      reg  [ QIW-1:0] i;  // its queue
      reg  [  EW-1:0] t;  // the queue's tail when its head was read
      reg  [W*EW-1:0] ent;  // the entries at positions 0 .. W - 1
      reg  [   W-1:0] pv;  // position valid
      reg  [W*FW-1:0] fld;  // their fields
      /* verilator lint_on UNUSEDSIGNAL */
      wire            ok;  // valid and not cancelled in this cycle
      assign ok = v && !chg[i];
      if (gk == 0) begin : g_head
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            v <= 1'b0;
          end else begin
            v <= a_v_q && q_ne[a_i_q];
          end
        end
        always @(posedge clk) begin
          i   <= a_i_q;
          t   <= q_tail[a_i_q*EW+:EW];
          ent <= {{((W - 1) * EW) {1'b0}}, q_head[a_i_q*EW+:EW]};
          pv  <= {{(W - 1) {1'b0}}, 1'b1};
          fld <= {(W * FW) {1'b0}};
        end
      end else begin : g_walk
        wire [  EW-1:0] cur = g_st[gk-1].ent[(gk-1)*EW+:EW];
        wire [W*EW-1:0] ent_d;
        wire [   W-1:0] pv_d;
        wire [W*FW-1:0] fld_d;
        for (gj = 0; gj < W; gj = gj + 1) begin : g_pos
          if (gj == gk) begin : g_rd
            // one NE-way select per stage: the next pointer of the entry at position k - 1
            assign ent_d[gj*EW+:EW] = e_next[cur*EW+:EW];
            assign pv_d[gj] = g_st[gk-1].pv[gj-1] && (cur != g_st[gk-1].t);
          end else begin : g_keep
            assign ent_d[gj*EW+:EW] = g_st[gk-1].ent[gj*EW+:EW];
            assign pv_d[gj] = g_st[gk-1].pv[gj];
          end
          if (gj == gk - 1) begin : g_fld
            assign fld_d[gj*FW+:FW] = f_fields(cur);
          end else begin : g_fkeep
            assign fld_d[gj*FW+:FW] = g_st[gk-1].fld[gj*FW+:FW];
          end
        end
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            v <= 1'b0;
          end else begin
            v <= g_st[gk-1].ok;
          end
        end
        always @(posedge clk) begin
          i   <= g_st[gk-1].i;
          t   <= g_st[gk-1].t;
          ent <= ent_d;
          pv  <= pv_d;
          fld <= fld_d;
        end
      end
    end
  endgenerate

  // ============================================================================================
  // Compare stage: the first position that pairs with the head (m, P2 and P3), else the first
  // that would pair but is a program still being staged (m_w, the waiting partner of P7), else
  // the first that would pair but waits for its predecessor (m_p: with sequential pages of a
  // plane pair, the head and its partner are released by one multi-plane done, so the walk
  // after the pop of the pair before finds both waiting)
  // ============================================================================================
  wire [W*FW-1:0] fl = g_st[W].fld;
  wire [W*EW-1:0] en = g_st[W].ent;
  wire [W-1:0] pvl = g_st[W].pv;
  wire [3:0] h_kind = fl[F_KIND+:4];
  wire h_plane = fl[F_PLANE];
  wire [7:0] h_page = fl[F_PAGE+:8];
  wire [1:0] h_code = fl[F_CODE+:2];
  wire [3:0] h_cwc = fl[F_CWC+:4];
  wire h_pk = fl[F_PK];
  wire [W-1:1] m;
  wire [W-1:1] m_w;
  wire [W-1:1] m_p;

  generate
    for (gk = 1; gk < W; gk = gk + 1) begin : g_cmp
      wire [FW-1:0] p = fl[gk*FW+:FW];
      wire [4:0] cw_sum = {1'b0, h_cwc} + {1'b0, p[F_CWC+:4]};
      // P2 without the partner's eligibility
      wire addr_ok = pvl[gk] && p[F_PK] && h_pk && (p[F_KIND+:4] == h_kind) &&
          (p[F_PLANE] != h_plane) && (p[F_CODE+:2] == h_code) &&
          ((h_kind == OPK_ERASE) || (p[F_PAGE+:8] == h_page)) &&
          ((h_kind != OPK_READ) || (cw_sum <= 5'd8));
      assign m[gk]   = addr_ok && p[F_ELIG];
      assign m_w[gk] = addr_ok && p[F_STGW] && (h_kind == OPK_PROGRAM);
      assign m_p[gk] = addr_ok && p[F_PRW];
    end
  endgenerate

  wire [W-1:1] mm = (|m) ? m : (|m_w) ? m_w : m_p;
  reg [1:0] sel;
  integer j;

  always @(*) begin
    sel = 2'd1;
    for (j = W - 1; j >= 1; j = j - 1) begin
      if (mm[j]) sel = j[1:0];
    end
  end

  wire [EW-1:0] sel_e = en[sel*EW+:EW];
  wire [1:0] sel_m1 = sel - 2'd1;
  wire [EW-1:0] sel_prev = en[sel_m1*EW+:EW];
  wire [QIW-1:0] wi = g_st[W].i;
  wire wr = g_st[W].ok;

  // ============================================================================================
  // Result registers, one per queue: cleared by a head change, written by a walk that was not
  // cancelled (a head change in the write cycle wins)
  // ============================================================================================
  reg [NQC-1:0] res_pr_q;
  reg [NQC-1:0] res_pw_q;
  reg [NQC-1:0] res_w1v_q;
  reg [NQC*2-1:0] res_pos_q;
  reg [NQC*EW-1:0] res_e2_q;
  reg [NQC*EW-1:0] res_prev_q;
  reg [NQC*EW-1:0] res_w1e_q;

  generate
    for (gi = 0; gi < NQC; gi = gi + 1) begin : g_res
      wire we = wr && (wi == gi[QIW-1:0]);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          res_v_q[gi]    <= 1'b0;
          res_full_q[gi] <= 1'b0;
          res_pr_q[gi]   <= 1'b0;
          res_pw_q[gi]   <= 1'b0;
          res_w1v_q[gi]  <= 1'b0;
        end else if (chg[gi]) begin
          res_v_q[gi] <= 1'b0;
        end else if (we) begin
          res_v_q[gi]    <= 1'b1;
          res_full_q[gi] <= pvl[W-1];
          res_pr_q[gi]   <= |m;
          res_pw_q[gi]   <= ((|m_w) || (|m_p)) && !(|m);
          res_w1v_q[gi]  <= pvl[1];
        end
      end
      always @(posedge clk) begin
        if (we) begin
          res_pos_q[gi*2+:2]    <= sel;
          res_e2_q[gi*EW+:EW]   <= sel_e;
          res_prev_q[gi*EW+:EW] <= sel_prev;
          res_w1e_q[gi*EW+:EW]  <= en[EW+:EW];
        end
      end
    end
  endgenerate

  assign r_v    = res_v_q;
  assign r_head = ph_q;
  assign r_pr   = res_pr_q;
  assign r_pw   = res_pw_q;
  assign r_pos  = res_pos_q;
  assign r_e2   = res_e2_q;
  assign r_prev = res_prev_q;
  assign r_w1v  = res_w1v_q;
  assign r_w1e  = res_w1e_q;

  // The arbiter's one-hot grant, the tail and the eligibility of the head are not needed
  // after the walk, and re-read entries have no pairable fields.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, dgnt, g_st[W].t, fl[F_ELIG], fl[F_STGW], fl[F_PRW], pvl[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
