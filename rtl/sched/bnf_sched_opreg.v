// bnf_sched_opreg: the die scheduler's operation registers, one per channel (the Die scheduler
// page, "Rules" 6; the Interfaces page, sd_op).
//
// Function: an issue decision loads the chosen entry's operation (the entry payload, the
//   re-read fields or the tag fields) into its channel's register, which drives sd_op_* until
//   the sequencer accepts it; a suspend or resume decision loads OPK_SUSPEND or OPK_RESUME with
//   the fields of the held program's or erase's entry (the sequencer uses its die and tag).
// Latency: the operation is on sd_op_* in the cycle after the issue decision.
// Handshakes: sd_op valid/ready per channel; op_free tells the arbitration that a channel's
//   register is empty (an issue is decided only for an empty register).
`include "bnf_assert.vh"

module bnf_sched_opreg #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer NRR         = 16,
    parameter integer BUF_SLOTS   = 128
) (
    // clock and reset
    input  wire                                                            clk,
    input  wire                                                            rst_n,
    // the decision: an issue, or a suspend or resume (ex_aux, ex_aux_res) of the held entry
    input  wire                                                            ex_issue,
    input  wire                                                            ex_aux,
    input  wire                                                            ex_aux_res,
    input  wire [                 ((NUM_CH > 1) ? $clog2(NUM_CH) : 1)-1:0] ex_ch,
    input  wire [       ((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] ex_ce,
    input  wire [                                $clog2(NUM_TAGS+NRR)-1:0] ex_entry,
    // entry, tag and re-read fields (bnf_sched_ent)
    input  wire [                                    (NUM_TAGS+NRR)*4-1:0] e_kind,
    input  wire [                                   (NUM_TAGS+NRR)*20-1:0] e_row,
    input  wire [                                    (NUM_TAGS+NRR)*3-1:0] e_cws,
    input  wire [                                    (NUM_TAGS+NRR)*4-1:0] e_cwc,
    input  wire [                                    (NUM_TAGS+NRR)*2-1:0] e_code,
    input  wire [                                          NUM_TAGS*8-1:0] t_faddr,
    input  wire [                                         NUM_TAGS*32-1:0] t_fdata,
    input  wire [                        NUM_TAGS*8*$clog2(BUF_SLOTS)-1:0] t_slots,
    input  wire [                                NRR*$clog2(NUM_TAGS)-1:0] r_tag,
    input  wire [                               NRR*$clog2(BUF_SLOTS)-1:0] r_ctx,
    input  wire [                                               NRR*4-1:0] r_oset,
    input  wire [                                                 NRR-1:0] r_soft,
    // channel registers empty
    output wire [                                              NUM_CH-1:0] op_free,
    // die operations to the channel sequencers (channel c in [c*W +: W])
    output wire [                                              NUM_CH-1:0] sd_op_valid,
    input  wire [                                              NUM_CH-1:0] sd_op_ready,
    output reg  [                                            NUM_CH*4-1:0] sd_op_kind,
    output reg  [NUM_CH*((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] sd_op_ce,
    output reg  [                             NUM_CH*$clog2(NUM_TAGS)-1:0] sd_op_tag,
    output reg  [                                           NUM_CH*20-1:0] sd_op_row,
    output reg  [                                            NUM_CH*3-1:0] sd_op_cw_start,
    output reg  [                                            NUM_CH*4-1:0] sd_op_cw_cnt,
    output reg  [                                            NUM_CH*2-1:0] sd_op_code,
    output reg  [                                            NUM_CH*4-1:0] sd_op_oset,
    output reg  [                                            NUM_CH*2-1:0] sd_op_nreads,
    output reg  [                            NUM_CH*$clog2(BUF_SLOTS)-1:0] sd_op_rctx,
    output reg  [                                              NUM_CH-1:0] sd_op_rctx_vld,
    output reg  [                                            NUM_CH*8-1:0] sd_op_faddr,
    output reg  [                                           NUM_CH*32-1:0] sd_op_fdata,
    output reg  [                          NUM_CH*8*$clog2(BUF_SLOTS)-1:0] sd_op_slots
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NE = NUM_TAGS + NRR;
  localparam integer EW = $clog2(NE);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer CTX_W = SLOT_W;
  localparam integer CHW = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer CEW = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer RRW = $clog2(NRR);
  localparam [EW-1:0] NT_E = NUM_TAGS[EW-1:0];  // first re-read entry

  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 2)

  integer j;

  reg [NUM_CH-1:0] op_v_q;
  wire ex_load = ex_issue || ex_aux;
  wire [3:0] ex_kind = !ex_aux ? e_kind[ex_entry*4+:4] : ex_aux_res ? OPK_RESUME : OPK_SUSPEND;

  wire ex_is_rr = (ex_entry >= NT_E);
  wire [EW-1:0] ex_rr_full = ex_entry - NT_E;
  wire [RRW-1:0] ex_rr_idx = ex_rr_full[RRW-1:0];
  wire [TAG_W-1:0] ex_tag = ex_is_rr ? r_tag[ex_rr_idx*TAG_W+:TAG_W] : ex_entry[TAG_W-1:0];

  genvar gch;
  generate
    for (gch = 0; gch < NUM_CH; gch = gch + 1) begin : g_op_v
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          op_v_q[gch] <= 1'b0;
        end else if (ex_load && ex_ch == gch[CHW-1:0]) begin
          op_v_q[gch] <= 1'b1;
        end else if (sd_op_ready[gch]) begin
          op_v_q[gch] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    for (j = 0; j < NUM_CH; j = j + 1) begin
      if (ex_load && ex_ch == j[CHW-1:0]) begin
        sd_op_kind[j*4+:4]                <= ex_kind;
        sd_op_ce[j*CEW+:CEW]              <= ex_ce;
        sd_op_tag[j*TAG_W+:TAG_W]         <= ex_tag;
        sd_op_row[j*20+:20]               <= e_row[ex_entry*20+:20];
        sd_op_cw_start[j*3+:3]            <= e_cws[ex_entry*3+:3];
        sd_op_cw_cnt[j*4+:4]              <= e_cwc[ex_entry*4+:4];
        sd_op_code[j*2+:2]                <= e_code[ex_entry*2+:2];
        sd_op_oset[j*4+:4]                <= ex_is_rr ? r_oset[ex_rr_idx*4+:4] : OSET_DEFAULT;
        sd_op_nreads[j*2+:2]              <= (ex_is_rr && r_soft[ex_rr_idx]) ? 2'd3 : 2'd1;
        sd_op_rctx[j*CTX_W+:CTX_W]        <= r_ctx[ex_rr_idx*CTX_W+:CTX_W];
        sd_op_rctx_vld[j]                 <= ex_is_rr;
        sd_op_faddr[j*8+:8]               <= t_faddr[ex_tag*8+:8];
        sd_op_fdata[j*32+:32]             <= t_fdata[ex_tag*32+:32];
        sd_op_slots[j*8*SLOT_W+:8*SLOT_W] <= t_slots[ex_tag*8*SLOT_W+:8*SLOT_W];
      end
    end
  end

  assign sd_op_valid = op_v_q;
  assign op_free     = ~op_v_q;

  // High bits of the re-read index subtraction are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, ex_rr_full};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
