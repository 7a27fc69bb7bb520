// bnf_sched_pair: multi-plane pairing of the die scheduler (the Die scheduler page, "Multi-plane
// pairing").
//
// Function: one window walker per channel (bnf_sched_pair_walk) keeps for each queue the
//   partner of its head (same kind, opposite plane, same code, same page for programs and
//   reads, at most 8 codewords for reads, no no-pair flag, partner eligible) or its waiting
//   partner (staging, or waiting for its predecessor); this module re-qualifies them against the
//   current head and the partner's current eligibility for the pick stages (a waiting partner
//   that has become eligible pairs at once), holds a die's eligible program head back while its
//   partner is still being staged (pairing hold, bounded by cfg_pair_hold cycles per head),
//   gives the entry behind each queue's head, holds the second-plane fields of each channel's
//   operation register, and splits a multi-plane done into the partner's done (entry tag2,
//   status data[15:8]) and then the head's (data[7:0]).
// Latency: a queue's partner is used PAIR_WIN + 5 cycles after the queue register update that
//   links it (more while other queues of the channel wait for the walker); the hold register
//   follows one cycle after; the entry behind a read-queue head is valid two cycles after the
//   head changes; the second-plane fields load with the operation register.
// Handshakes: cs_done in (from the done input stage, bnf_sched_dnin) and out (to the done
//   arbiter): the stage's ready is given with the second half of a multi-plane done; pr_sub
//   marks the first half.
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
    // an entry left from behind the queue's head in the cycle before (its window changed)
    input  wire [                     NUM_CH*DIES_PER_CH*4-1:0] q_mchg,
    // entries
    input  wire [                             NUM_TAGS+NRR-1:0] e_valid,
    input  wire [                         (NUM_TAGS+NRR)*4-1:0] e_kind,
    input  wire [                        (NUM_TAGS+NRR)*20-1:0] e_row,
    input  wire [                         (NUM_TAGS+NRR)*3-1:0] e_cws,
    input  wire [                         (NUM_TAGS+NRR)*4-1:0] e_cwc,
    input  wire [                         (NUM_TAGS+NRR)*2-1:0] e_code,
    input  wire [                             NUM_TAGS+NRR-1:0] f_elig,
    input  wire [                             NUM_TAGS+NRR-1:0] f_stg_wait,
    input  wire [                             NUM_TAGS+NRR-1:0] f_pred_wait,
    input  wire [                             NUM_TAGS+NRR-1:0] e_aged,
    input  wire [             NUM_TAGS*8*$clog2(BUF_SLOTS)-1:0] t_slots,
    // dies that take no pair (suspended, or an open cache-read chain)
    input  wire [                       NUM_CH*DIES_PER_CH-1:0] no_pair,
    // dies whose write head takes no pairing hold (dependency mode, the head not a dependency)
    input  wire [                       NUM_CH*DIES_PER_CH-1:0] no_hold,
    // partner of each queue's head, to the pick stages
    output wire [                     NUM_CH*DIES_PER_CH*4-1:0] pr_ok,
    output wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] pr_e2,
    output wire [                   NUM_CH*DIES_PER_CH*4*2-1:0] pr_pos,
    output wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] pr_prev,
    // pairing hold: the die's write head is held back from the candidate stage
    output reg  [                       NUM_CH*DIES_PER_CH-1:0] pr_hold,
    // the last of the re-reads that lead each queue (while its head is a re-read)
    input  wire [NUM_CH*DIES_PER_CH*4*$clog2(NUM_TAGS+NRR)-1:0] q_rlead,
    // window position 1 of each queue, for the chain stage: the entry behind the head, or
    // behind the leading re-reads of a read queue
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
    // dones: from the done input stage, and as the done arbiter sees them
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
  localparam [EW-1:0] NT_E = NUM_TAGS[EW-1:0];  // entries from NT_E on are re-reads
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer CHW = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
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
  // Window walkers, one per channel (P1): the result registers of the channel's queues
  // ============================================================================================
  localparam integer NQC = DIES_PER_CH * 4;  // queues of a channel

  wire [   NQ-1:0] wk_v;
  wire [NQ*EW-1:0] wk_head;
  wire [   NQ-1:0] wk_pr;
  wire [   NQ-1:0] wk_pw;
  wire [ NQ*2-1:0] wk_pos;
  wire [NQ*EW-1:0] wk_e2;
  wire [NQ*EW-1:0] wk_prev;
  wire [   NQ-1:0] wk_w1v;
  wire [NQ*EW-1:0] wk_w1e;
  wire [   NQ-1:0] wake;

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_walk
      bnf_sched_pair_walk #(
          .NQC     (NQC),
          .NE      (NE),
          .NUM_TAGS(NUM_TAGS),
          .PAIR_WIN(PAIR_WIN)
      ) u_walk (
          .clk        (clk),
          .rst_n      (rst_n),
          .q_ne       (q_ne[gc*NQC+:NQC]),
          .q_head     (q_head[gc*NQC*EW+:NQC*EW]),
          .q_tail     (q_tail[gc*NQC*EW+:NQC*EW]),
          .q_mchg     (q_mchg[gc*NQC+:NQC]),
          .e_next     (e_next),
          .e_kind     (e_kind),
          .e_row      (e_row),
          .e_cwc      (e_cwc),
          .e_code     (e_code),
          .e_pk       (e_pk),
          .f_elig     (f_elig),
          .f_stg_wait (f_stg_wait),
          .f_pred_wait(f_pred_wait),
          .wake       (wake[gc*NQC+:NQC]),
          .r_v        (wk_v[gc*NQC+:NQC]),
          .r_head     (wk_head[gc*NQC*EW+:NQC*EW]),
          .r_pr       (wk_pr[gc*NQC+:NQC]),
          .r_pw       (wk_pw[gc*NQC+:NQC]),
          .r_pos      (wk_pos[gc*NQC*2+:NQC*2]),
          .r_e2       (wk_e2[gc*NQC*EW+:NQC*EW]),
          .r_prev     (wk_prev[gc*NQC*EW+:NQC*EW]),
          .r_w1v      (wk_w1v[gc*NQC+:NQC]),
          .r_w1e      (wk_w1e[gc*NQC*EW+:NQC*EW])
      );
    end
  endgenerate

  // ============================================================================================
  // Partners re-qualified per queue; the entry behind each read-queue head
  // ============================================================================================
  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_q
      localparam integer CLS = gq % 4;
      wire [EW-1:0] head = q_head[gq*EW+:EW];
      wire [EW-1:0] e2 = wk_e2[gq*EW+:EW];
      // the result belongs to the current head
      wire cur = wk_v[gq] && q_ne[gq] && (wk_head[gq*EW+:EW] == head);
      wire e2_elig = f_elig[e2];

      // A waiting partner that has become eligible is the partner as well: its position and the
      // address compare of its walk still hold while the head is the one of the result (P1), and
      // it is taken at once, before the walk that its eligibility starts. So the two pages of a
      // plane pair whose predecessors are released by one multi-plane done leave together,
      // although the head is issued a few cycles after that done.
      assign pr_ok[gq] = cfg_mp_en && cur && (wk_pr[gq] || wk_pw[gq]) && e2_elig && !no_pair[gq/4];
      assign pr_e2[gq*EW+:EW] = e2;
      assign pr_pos[gq*2+:2] = wk_pos[gq*2+:2];
      assign pr_prev[gq*EW+:EW] = wk_prev[gq*EW+:EW];

      if (CLS == {30'd0, CLS_WR}) begin : g_wr
        // The waiting partner holds the head while it is still being staged; once it is
        // eligible it pairs at once (pr_ok), and an abort or a staging error ends the hold at
        // once. A partner that waits for its predecessor holds nothing: its predecessor's done
        // releases it no later than it frees the die. Its eligibility wakes a walk that writes
        // it as the partner of the result.
        wire pw_on = cur && wk_pw[gq];
        reg  wk_el_q;
        assign pw_live[gq] = pw_on && f_stg_wait[e2];
        assign wake[gq] = pw_on && e2_elig && !wk_el_q;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            wk_el_q <= 1'b0;
          end else begin
            wk_el_q <= pw_on && e2_elig;
          end
        end
      end else begin : g_nwr
        assign pw_live[gq] = 1'b0;
        assign wake[gq] = 1'b0;
      end

      if (CLS == {30'd0, CLS_HRD} || CLS == {30'd0, CLS_BRD}) begin : g_rd
        // Position 1 of a read queue, read in every cycle from the head's next pointer or, in a
        // queue led by re-reads, from the next pointer of the last of them: the chain stage's
        // window holds the head and the first reads behind it (re-reads never chain, and a
        // re-read queued at the front would otherwise move the chain's successor back). Valid
        // while the entry it was read for is still the head (a re-read queued behind the head
        // changes the last one: the chain stage sees that insertion as a queue event): the
        // chain stage sees the entry behind a new head two cycles after the pop. The select's
        // index is one of two flops, chosen by a flop (the head's top bit: entries from
        // NUM_TAGS on are re-reads and NRR < NUM_TAGS), and its result is registered.
        wire [EW-1:0] tail = q_tail[gq*EW+:EW];
        wire          rr_led = head >= NT_E;
        wire [EW-1:0] w1_src = rr_led ? q_rlead[gq*EW+:EW] : head;
        reg  [EW-1:0] w1_e_q;
        reg  [EW-1:0] w1_src_q;
        reg           w1_v_q;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            w1_v_q <= 1'b0;
          end else begin
            w1_v_q <= q_ne[gq] && (w1_src != tail);
          end
        end
        always @(posedge clk) begin
          w1_e_q   <= e_next[w1_src*EW+:EW];
          w1_src_q <= head;
        end
        assign w1_v[gq] = q_ne[gq] && w1_v_q && (w1_src_q == head);
        assign w1_e[gq*EW+:EW] = w1_e_q;
      end else begin : g_nrd
        assign w1_v[gq] = cur && wk_w1v[gq];
        assign w1_e[gq*EW+:EW] = wk_w1e[gq*EW+:EW];
      end
    end
  endgenerate

  // ============================================================================================
  // Pairing hold (P7): per die, the write head is held while a waiting partner is still being
  // staged, for at most cfg_pair_hold cycles in which the head is eligible. The hold register
  // is computed from registered state, so it falls one cycle after the partner's staging
  // completes; from that cycle on the partner pairs (pr_ok), so the head never goes alone in
  // between.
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
          !no_hold[gd] &&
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

  // Re-read entries never pair; the leading re-reads of the write and erase queues (there are
  // none) are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, e_valid, pw_live, wk_w1v, wk_w1e, q_rlead};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
