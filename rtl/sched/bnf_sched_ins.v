// bnf_sched_ins: the die scheduler's insertion pipeline (the Die scheduler page, "Rules" 1-2).
//
// Function: accepts a command (qm_cmd) or, when no command is offered, a re-read (rc_rd) into
//   the lowest free re-read entry; decodes the class; compares the new entry's (die, block) with
//   every valid entry that is latest for its block (compare stage) and hands the registered
//   one-hot match to the update stage (ins_upd_q), where bnf_sched_ent and bnf_sched_queue
//   write the entry and its queue; for a program or erase, the same compare also marks every
//   read command of its block that is not closed (queued, on the die, or with codewords in
//   recovery: e_rd_open), registered into ins_rdm_q.
// Latency: accept, then compare (ins_v_q), then update (ins_upd_q): the entry is written at the
//   end of the second cycle after acceptance; a new input is accepted only when both stages are
//   empty (every other cycle at most).
// Handshakes: qm_cmd and rc_rd valid/ready (a command has priority; rc_rd_ready is low while
//   a command is offered or no re-read entry is free).
`include "bnf_assert.vh"

module bnf_sched_ins #(
    parameter integer NDIE     = 32,
    parameter integer NUM_TAGS = 64,
    parameter integer NRR      = 16
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // commands from the queue manager
    input  wire                                   qm_cmd_valid,
    output wire                                   qm_cmd_ready,
    input  wire [           $clog2(NUM_TAGS)-1:0] qm_cmd_tag,
    input  wire [                            1:0] qm_cmd_ring,
    input  wire [                            3:0] qm_cmd_kind,
    input  wire [               $clog2(NDIE)-1:0] qm_cmd_die,
    input  wire [                           19:0] qm_cmd_row,
    input  wire [                            2:0] qm_cmd_cw_start,
    input  wire [                            3:0] qm_cmd_cw_cnt,
    input  wire [                            1:0] qm_cmd_code,
    // re-reads from the recovery controller
    input  wire                                   rc_rd_valid,
    output wire                                   rc_rd_ready,
    input  wire [           $clog2(NUM_TAGS)-1:0] rc_rd_tag,
    input  wire [               $clog2(NDIE)-1:0] rc_rd_die,
    input  wire [                           19:0] rc_rd_row,
    input  wire [                            2:0] rc_rd_cw,
    input  wire [                            1:0] rc_rd_code,
    // entry state (bnf_sched_ent), entry e in [e*W +: W]
    input  wire [               NUM_TAGS+NRR-1:0] e_valid,
    input  wire [               NUM_TAGS+NRR-1:0] e_latest,
    input  wire [(NUM_TAGS+NRR)*$clog2(NDIE)-1:0] e_die,
    input  wire [          (NUM_TAGS+NRR)*12-1:0] e_block,
    input  wire [                        NRR-1:0] r_free,
    input  wire [                   NUM_TAGS-1:0] t_bg,
    // read commands not closed (bnf_sched_ent), tag t
    input  wire [                   NUM_TAGS-1:0] e_rd_open,
    // accepted inputs
    output wire                                   acc_cmd,
    output wire                                   acc_rr,
    output wire [                $clog2(NRR)-1:0] rr_pick_i,
    output wire [       $clog2(NUM_TAGS+NRR)-1:0] rr_pick_e,
    // compare and update stages
    output reg                                    ins_v_q,
    output reg                                    ins_upd_q,
    output reg  [       $clog2(NUM_TAGS+NRR)-1:0] ins_e_q,
    output reg                                    ins_rr_q,
    output reg  [               $clog2(NDIE)-1:0] ins_die_q,
    output reg  [                            1:0] ins_cls_q,
    output reg  [                            3:0] ins_kind_q,
    output reg  [                           19:0] ins_row_q,
    output reg  [                            2:0] ins_cws_q,
    output reg  [                            3:0] ins_cwc_q,
    output reg  [                            1:0] ins_code_q,
    output reg                                    ins_blk_q,
    output reg  [               NUM_TAGS+NRR-1:0] ins_match_q,
    // a program's or erase's same-block reads that are not closed, tag t
    output reg  [                   NUM_TAGS-1:0] ins_rdm_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "bnf_sched_defs.vh"

  localparam integer NE = NUM_TAGS + NRR;
  localparam integer EW = $clog2(NE);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DIE_W = $clog2(NDIE);
  localparam integer RRW = $clog2(NRR);
  localparam [EW-1:0] NT_E = NUM_TAGS[EW-1:0];  // first re-read entry

  `BNF_ELAB_CHECK(g_chk_nrr, NRR >= 2 && (NRR & (NRR - 1)) == 0)

  integer i;

  wire [NRR-1:0] rr_pick_oh;
  wire rr_any_free = |r_free;
  wire ins_idle = !ins_v_q && !ins_upd_q;
  // A read-level sweep reads its block: it keeps same-block order like an erase.
  wire              cmd_is_blk = (qm_cmd_kind == OPK_READ) || (qm_cmd_kind == OPK_PROGRAM) ||
                                 (qm_cmd_kind == OPK_ERASE) || (qm_cmd_kind == OPK_SWEEP);
  reg [1:0] cmd_cls;

  assign acc_cmd      = qm_cmd_valid && ins_idle;
  assign acc_rr       = rc_rd_valid && !qm_cmd_valid && ins_idle && rr_any_free;
  assign qm_cmd_ready = ins_idle;
  assign rc_rd_ready  = !qm_cmd_valid && ins_idle && rr_any_free;

  // Lowest free re-read entry
  bnf_arb_prio #(
      .N(NRR)
  ) u_rr_pick (
      .req    (r_free),
      .gnt    (rr_pick_oh),
      .gnt_idx(rr_pick_i)
  );

  assign rr_pick_e = NT_E + {{(EW - RRW) {1'b0}}, rr_pick_i};

  always @(*) begin
    case (qm_cmd_kind)
      OPK_READ:    cmd_cls = (qm_cmd_ring == RING_HOST_RD) ? CLS_HRD : CLS_BRD;
      OPK_PROGRAM: cmd_cls = CLS_WR;
      default:     cmd_cls = CLS_ER;
    endcase
  end

  // Compare stage: the youngest outstanding command to the same block of the same die, and for
  // a program or erase the same block's read commands that are not closed. A tag entry keeps
  // its die and row after its done, while its codewords are in recovery.
  wire ins_pe = !ins_rr_q && ((ins_kind_q == OPK_PROGRAM) || (ins_kind_q == OPK_ERASE));
  reg [NE-1:0] ins_blk_eq;
  reg [NE-1:0] ins_match_d;
  reg [NUM_TAGS-1:0] ins_rdm_d;
  always @(*) begin
    for (i = 0; i < NE; i = i + 1) begin
      ins_blk_eq[i]  = ins_blk_q && (e_die[i*DIE_W+:DIE_W] == ins_die_q) &&
                       (e_block[i*12+:12] == ins_row_q[19:8]);
      ins_match_d[i] = ins_blk_eq[i] && e_valid[i] && e_latest[i];
    end
    for (i = 0; i < NUM_TAGS; i = i + 1) begin
      ins_rdm_d[i] = ins_pe && ins_blk_eq[i] && e_rd_open[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_v_q   <= 1'b0;
      ins_upd_q <= 1'b0;
    end else begin
      ins_v_q   <= acc_cmd || acc_rr;
      ins_upd_q <= ins_v_q;
    end
  end

  always @(posedge clk) begin
    if (acc_cmd) begin
      ins_e_q    <= {{(EW - TAG_W) {1'b0}}, qm_cmd_tag};
      ins_rr_q   <= 1'b0;
      ins_die_q  <= qm_cmd_die;
      ins_cls_q  <= cmd_cls;
      ins_kind_q <= qm_cmd_kind;
      ins_row_q  <= qm_cmd_row;
      ins_cws_q  <= qm_cmd_cw_start;
      ins_cwc_q  <= qm_cmd_cw_cnt;
      ins_code_q <= qm_cmd_code;
      ins_blk_q  <= cmd_is_blk;
    end else if (acc_rr) begin
      ins_e_q    <= rr_pick_e;
      ins_rr_q   <= 1'b1;
      ins_die_q  <= rc_rd_die;
      ins_cls_q  <= t_bg[rc_rd_tag] ? CLS_BRD : CLS_HRD;
      ins_kind_q <= OPK_READ;
      ins_row_q  <= rc_rd_row;
      ins_cws_q  <= rc_rd_cw;
      ins_cwc_q  <= 4'd1;
      ins_code_q <= rc_rd_code;
      ins_blk_q  <= 1'b0;
    end
    if (ins_v_q) begin
      ins_match_q <= ins_match_d;
      ins_rdm_q   <= ins_rdm_d;
    end
  end

  // The one-hot grant duplicates gnt_idx.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, rr_pick_oh};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
