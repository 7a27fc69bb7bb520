// bnf_sched_pair: multi-plane pairing of the die scheduler (the Die scheduler page, "Multi-plane
// pairing").
//
// Function: keeps per queue a window of the PAIR_WIN - 1 entries behind the head (one next
//   pointer read per position and cycle, each position valid while it still follows the one
//   before it), registers the fields of the head and the window, compares them into a partner
//   per queue (same kind, opposite plane, same code, same page for programs and reads, at most
//   8 codewords for reads, no no-pair flag, partner eligible), and gives the pick stages the
//   partner of each queue re-qualified against the current head and eligibility. Holds a
//   die's eligible program head back while its partner is still being staged (pairing hold,
//   bounded by cfg_pair_hold cycles per head). Holds the second-plane fields of each channel's
//   operation register, and splits a multi-plane done into the partner's done (entry tag2,
//   status data[15:8]) and then the head's (data[7:0]).
// Latency: a new queue head has its partner two cycles after its window is complete (window
//   position k takes k cycles); the hold register follows one cycle after the partner; the
//   second-plane fields load with the operation register.
// Handshakes: cs_done in (from the sequencer) and out (to the done arbiter): the sequencer's
//   ready is given with the second half of a multi-plane done; pr_sub marks the first half.
`include "bnf_assert.vh"

module bnf_sched_pair #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer NRR         = 16,
    parameter integer BUF_SLOTS   = 128,
    parameter integer PAIR_WIN    = 4
) (
    // clock and reset
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire                                                 cfg_mp_en,
    input  wire [                                         15:0] cfg_pair_hold,
    // accepted command: its no-pair flag
    input  wire                                                 acc_cmd,
    input  wire [                         $clog2(NUM_TAGS)-1:0] qm_cmd_tag,
    input  wire                                                 qm_cmd_nopair,
    // queues (q = die * 4 + class) and next pointers
    input  wire [                     NUM_CH*DIES_PER_CH*4-1:0] q_ne,
    input  wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] q_head,
    input  wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] q_tail,
    input  wire [      (NUM_TAGS+NRR)*$clog2(NUM_TAGS+NRR)-1:0] e_next,
    // entries
    input  wire [                             NUM_TAGS+NRR-1:0] e_valid,
    input  wire [                         (NUM_TAGS+NRR)*4-1:0] e_kind,
    input  wire [                        (NUM_TAGS+NRR)*20-1:0] e_row,
    input  wire [                         (NUM_TAGS+NRR)*3-1:0] e_cws,
    input  wire [                         (NUM_TAGS+NRR)*4-1:0] e_cwc,
    input  wire [                         (NUM_TAGS+NRR)*2-1:0] e_code,
    input  wire [                             NUM_TAGS+NRR-1:0] f_elig,
    input  wire [                             NUM_TAGS+NRR-1:0] f_stg_wait,
    input  wire [                             NUM_TAGS+NRR-1:0] e_aged,
    input  wire [             NUM_TAGS*8*$clog2(BUF_SLOTS)-1:0] t_slots,
    // dies that take no pair (suspended, or an open cache-read chain)
    input  wire [                       NUM_CH*DIES_PER_CH-1:0] no_pair,
    // partner of each queue's head, to the pick stages
    output wire [                     NUM_CH*DIES_PER_CH*4-1:0] pr_ok,
    output wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] pr_e2,
    output wire [                   NUM_CH*DIES_PER_CH*4*2-1:0] pr_pos,
    output wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] pr_prev,
    // pairing hold: the die's write head is held back from the candidate stage
    output reg  [                       NUM_CH*DIES_PER_CH-1:0] pr_hold,
    // window position 1 of each queue (the entry behind the head), for the chain stage
    output wire [                     NUM_CH*DIES_PER_CH*4-1:0] w1_v,
    output wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] w1_e,
    // the decision: operation register load of channel ex_ch; ex_pair: a pair is issued
    input  wire                                                 ex_load,
    input  wire                                                 ex_pair,
    input  wire [      ((NUM_CH > 1) ? $clog2(NUM_CH) : 1)-1:0] ex_ch,
    input  wire [                     $clog2(NUM_TAGS+NRR)-1:0] ex_e2,
    // second-plane fields of the operation registers
    output reg  [                                   NUM_CH-1:0] sd_op_mp,
    output reg  [                  NUM_CH*$clog2(NUM_TAGS)-1:0] sd_op_tag2,
    output reg  [                                NUM_CH*20-1:0] sd_op_row2,
    output reg  [                                 NUM_CH*3-1:0] sd_op_cw_start2,
    output reg  [                                 NUM_CH*4-1:0] sd_op_cw_cnt2,
    output reg  [               NUM_CH*8*$clog2(BUF_SLOTS)-1:0] sd_op_slots2,
    // dones: from the sequencers, and as the done arbiter sees them
    input  wire [                                   NUM_CH-1:0] cs_done_valid,
    output wire [                                   NUM_CH-1:0] cs_done_ready,
    input  wire [                                   NUM_CH-1:0] cs_done_mp,
    input  wire [                  NUM_CH*$clog2(NUM_TAGS)-1:0] cs_done_tag2,
    input  wire [                                 NUM_CH*8-1:0] cs_done_status,
    input  wire [                                NUM_CH*32-1:0] cs_done_data,
    input  wire [                                   NUM_CH-1:0] dn_ready,
    output wire [                                 NUM_CH*8-1:0] dn_status,
    output wire [                                NUM_CH*32-1:0] dn_data,
    output wire [                                   NUM_CH-1:0] pr_sub,
    output wire [              NUM_CH*$clog2(NUM_TAGS+NRR)-1:0] pr_sub_entry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NDIE = NUM_CH * DIES_PER_CH;
  localparam integer NQ = NDIE * 4;
  localparam integer NE = NUM_TAGS + NRR;
  localparam integer EW = $clog2(NE);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer CHW = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer W = PAIR_WIN;
  // Registered fields of one window position (bit offsets): position valid, eligible,
  // pairable (tag entry, no no-pair flag), staging incomplete (f_stg_wait), codeword count,
  // code, page, plane, kind
  localparam integer F_OK = 0;
  localparam integer F_ELIG = 1;
  localparam integer F_PK = 2;
  localparam integer F_STGW = 3;
  localparam integer F_CWC = 4;
  localparam integer F_CODE = 8;
  localparam integer F_PAGE = 10;
  localparam integer F_PLANE = 18;
  localparam integer F_KIND = 19;
  localparam integer FW = 23;

  `BNF_ELAB_CHECK(g_chk_win, PAIR_WIN >= 2 && PAIR_WIN <= 4)
  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && (1 << TAG_W) == NUM_TAGS)

  // ============================================================================================
  // No-pair flag of each tag, written when the command is accepted
  // ============================================================================================
  reg [NUM_TAGS-1:0] np_q;

  always @(posedge clk) begin
    if (acc_cmd) np_q[qm_cmd_tag] <= qm_cmd_nopair;
  end

  // Pairable entry: a tag entry of a kind that pairs, without the no-pair flag
  wire [NE-1:0] e_pk;
  // A waiting partner (P7) found for the current head of each queue
  wire [NQ-1:0] pw_live;
  genvar ge;
  generate
    for (ge = 0; ge < NE; ge = ge + 1) begin : g_pk
      if (ge < NUM_TAGS) begin : g_tag
        wire [3:0] k = e_kind[ge*4+:4];
        assign e_pk[ge] = e_valid[ge] && !np_q[ge] &&
            ((k == OPK_READ) || (k == OPK_PROGRAM) || (k == OPK_ERASE));
      end else begin : g_rr
        assign e_pk[ge] = 1'b0;
      end
    end
  endgenerate

  // ============================================================================================
  // Windows, fields and partners per queue
  // ============================================================================================
  genvar gq;
  genvar gk;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_q
      wire [EW-1:0] head = q_head[gq*EW+:EW];
      wire [EW-1:0] tail = q_tail[gq*EW+:EW];
      reg [EW-1:0] w_e_q[1:W-1];  // window entries
      reg [EW-1:0] w_src_q[1:W-1];  // the entry each was read from
      reg [W-1:1] w_v_q;  // the entry it was read from was not the tail
      wire [W-1:0] w_ok;  // position k follows the head now
      wire [EW-1:0] w_at[0:W-1];

      assign w_at[0] = head;
      assign w_ok[0] = q_ne[gq];
      for (gk = 1; gk < W; gk = gk + 1) begin : g_pos
        assign w_at[gk] = w_e_q[gk];
        assign w_ok[gk] = w_ok[gk-1] && w_v_q[gk] && (w_src_q[gk] == w_at[gk-1]);
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            w_v_q[gk] <= 1'b0;
          end else begin
            w_v_q[gk] <= w_ok[gk-1] && (w_at[gk-1] != tail);
          end
        end
        always @(posedge clk) begin
          w_e_q[gk]   <= e_next[w_at[gk-1]*EW+:EW];
          w_src_q[gk] <= w_at[gk-1];
        end
      end

      // Field stage: the fields of every position, registered
      reg [FW-1:0] fd_q  [0:W-1];
      reg [EW-1:0] fd_e_q[0:W-1];
      for (gk = 0; gk < W; gk = gk + 1) begin : g_fd
        wire [EW-1:0] e = w_at[gk];
        always @(posedge clk) begin
          fd_e_q[gk] <= e;
          fd_q[gk] <= {
            e_kind[e*4+:4],
            e_row[e*20+8],
            e_row[e*20+:8],
            e_code[e*2+:2],
            e_cwc[e*4+:4],
            f_stg_wait[e],
            e_pk[e],
            f_elig[e],
            w_ok[gk]
          };
        end
      end

      // Compare stage: the first position that pairs with the head (m), and the first position
      // that would pair but is a program still being staged (m_w, for the pairing hold)
      wire [3:0] h_kind = fd_q[0][F_KIND+:4];
      wire h_plane = fd_q[0][F_PLANE];
      wire [7:0] h_page = fd_q[0][F_PAGE+:8];
      wire [1:0] h_code = fd_q[0][F_CODE+:2];
      wire [3:0] h_cwc = fd_q[0][F_CWC+:4];
      wire h_pk = fd_q[0][F_PK];
      wire [W-1:1] m;
      wire [W-1:1] m_w;
      for (gk = 1; gk < W; gk = gk + 1) begin : g_cmp
        wire [3:0] p_kind = fd_q[gk][F_KIND+:4];
        wire p_plane = fd_q[gk][F_PLANE];
        wire [7:0] p_page = fd_q[gk][F_PAGE+:8];
        wire [1:0] p_code = fd_q[gk][F_CODE+:2];
        wire [3:0] p_cwc = fd_q[gk][F_CWC+:4];
        wire [4:0] cw_sum = {1'b0, h_cwc} + {1'b0, p_cwc};
        // P2 without the partner's eligibility
        wire addr_ok = fd_q[gk][F_OK] && fd_q[gk][F_PK] && h_pk && fd_q[0][F_OK] &&
            (p_kind == h_kind) && (p_plane != h_plane) && (p_code == h_code) &&
            ((h_kind == OPK_ERASE) || (p_page == h_page)) &&
            ((h_kind != OPK_READ) || (cw_sum <= 5'd8));
        assign m[gk]   = addr_ok && fd_q[gk][F_ELIG];
        assign m_w[gk] = addr_ok && fd_q[gk][F_STGW] && (h_kind == OPK_PROGRAM);
      end

      reg              pr_v_q;
      reg              pw_v_q;  // a partner that is still being staged, and none under P3
      reg     [   1:0] pr_pos_q;
      reg     [EW-1:0] pr_e2_q;
      reg     [EW-1:0] pr_prev_q;
      reg     [EW-1:0] pr_head_q;
      reg     [   1:0] sel;
      wire    [   1:0] sel_prev = (sel == 2'd0) ? 2'd0 : sel - 2'd1;
      integer          j;

      always @(*) begin
        sel = 2'd0;
        for (j = W - 1; j >= 1; j = j - 1) begin
          if (m[j]) sel = j[1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pr_v_q <= 1'b0;
          pw_v_q <= 1'b0;
        end else begin
          pr_v_q <= |m;
          pw_v_q <= (|m_w) && !(|m);
        end
      end

      always @(posedge clk) begin
        pr_pos_q  <= sel;
        pr_e2_q   <= fd_e_q[sel];
        pr_prev_q <= fd_e_q[sel_prev];
        pr_head_q <= fd_e_q[0];
      end

      // Re-qualified against the current head and the partner's current eligibility
      assign pr_ok[gq] = cfg_mp_en && pr_v_q && q_ne[gq] && (pr_head_q == head) &&
          f_elig[pr_e2_q] && !no_pair[gq/4];
      assign pr_e2[gq*EW+:EW] = pr_e2_q;
      assign pr_pos[gq*2+:2] = pr_pos_q;
      assign pr_prev[gq*EW+:EW] = pr_prev_q;
      assign pw_live[gq] = pw_v_q && q_ne[gq] && (pr_head_q == head);
      assign w1_v[gq] = w_ok[1];
      assign w1_e[gq*EW+:EW] = w_e_q[1];

      // Fields not needed by the compare of some positions.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_pos = &{1'b0, fd_q[0][F_ELIG], fd_q[0][F_STGW]};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // ============================================================================================
  // Pairing hold (P7): per die, the write head is held while a waiting partner is found for it,
  // for at most cfg_pair_hold cycles in which the head is eligible. The hold register is
  // computed from registered state; the partner's eligibility ends the waiting match (pw_v_q)
  // in the cycle in which the partner match (pr_v_q) rises, so the pair is found before the
  // hold falls and the head never goes alone in between (it loses one cycle at most).
  // ============================================================================================
  reg [  15:0] hd_cnt_q [0:NDIE-1];  // cycles the current write head has been held, eligible
  reg [EW-1:0] hd_head_q[0:NDIE-1];  // the write head the count belongs to

  genvar gd;
  generate
    for (gd = 0; gd < NDIE; gd = gd + 1) begin : g_hold
      localparam integer QW = gd * 4 + {30'd0, CLS_WR};
      wire [EW-1:0] head = q_head[QW*EW+:EW];
      // The count restarts with a new head, and while the queue is empty (a tag that returns
      // to the head of this queue later is a new command).
      wire same = (hd_head_q[gd] == head) && q_ne[QW];
      // this cycle counts when the head is held and eligible; the hold goes on only while the
      // count including this cycle is below the bound
      wire inc = pr_hold[gd] && f_elig[head];
      wire [16:0] cnt_nx = {1'b0, hd_cnt_q[gd]} + {16'd0, inc};
      wire left = !same || (cnt_nx < {1'b0, cfg_pair_hold});
      wire arm = cfg_mp_en && (cfg_pair_hold != 16'd0) && pw_live[QW] && !no_pair[gd] &&
          !e_aged[head] && left;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pr_hold[gd]   <= 1'b0;
          hd_cnt_q[gd]  <= 16'd0;
          hd_head_q[gd] <= {EW{1'b0}};
        end else begin
          pr_hold[gd] <= arm;
          if (!same) begin
            hd_head_q[gd] <= head;
            hd_cnt_q[gd]  <= 16'd0;
          end else if (inc && !cnt_nx[16]) begin
            hd_cnt_q[gd] <= cnt_nx[15:0];
          end
        end
      end
    end
  endgenerate

  // ============================================================================================
  // Second-plane fields of the operation registers
  // ============================================================================================
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_op_mp <= {NUM_CH{1'b0}};
    end else begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (ex_load && ex_ch == c[CHW-1:0]) sd_op_mp[c] <= ex_pair;
      end
    end
  end

  wire [TAG_W-1:0] ex_tag2 = ex_e2[TAG_W-1:0];

  always @(posedge clk) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (ex_load && ex_pair && ex_ch == c[CHW-1:0]) begin
        sd_op_tag2[c*TAG_W+:TAG_W]         <= ex_tag2;
        sd_op_row2[c*20+:20]               <= e_row[ex_e2*20+:20];
        sd_op_cw_start2[c*3+:3]            <= e_cws[ex_e2*3+:3];
        sd_op_cw_cnt2[c*4+:4]              <= e_cwc[ex_e2*4+:4];
        sd_op_slots2[c*8*SLOT_W+:8*SLOT_W] <= t_slots[ex_tag2*8*SLOT_W+:8*SLOT_W];
      end
    end
  end

  // ============================================================================================
  // Multi-plane dones: the partner's half first (not the end of the die's busy state), then
  // the head's; the sequencer's done is taken with the second half
  // ============================================================================================
  reg [NUM_CH-1:0] half_q;  // the partner's half of channel c's done has been taken

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_dn
      wire mp = cs_done_mp[gc];
      wire take = cs_done_valid[gc] && dn_ready[gc];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          half_q[gc] <= 1'b0;
        end else if (take && mp) begin
          half_q[gc] <= !half_q[gc];
        end
      end
      assign cs_done_ready[gc] = dn_ready[gc] && (!mp || half_q[gc]);
      assign pr_sub[gc] = mp && !half_q[gc];
      assign dn_status[gc*8+:8] = !mp ? cs_done_status[gc*8+:8] :
          half_q[gc] ? cs_done_data[gc*32+:8] : cs_done_data[gc*32+8+:8];
      assign dn_data[gc*32+:32] = mp ? 32'd0 : cs_done_data[gc*32+:32];
      assign pr_sub_entry[gc*EW+:EW] = {{(EW - TAG_W) {1'b0}}, cs_done_tag2[gc*TAG_W+:TAG_W]};
    end
  endgenerate

  // Re-read entries never pair.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, e_valid, pw_live};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
