// bnf_sched_rpt: the die scheduler's done and leave reports (the Die scheduler page, "Rules"
// 7, 9 and 10).
//
// Function: takes the sequencers' dones from the done input stage (bnf_sched_dnin) one channel
//   per cycle (round robin) and decodes the entry (the die's, or the suspend controller's held
//   program or erase; a suspend's or resume's done has none); writes the sd_done FIFO (a tag
//   entry's done or leave) and the sd_rd_drop FIFO (a re-read's failed done or leave, with its
//   status); loads the slot-free register with the staged slots of a program that leaves
//   without an operation and returns them on sd_free, one per cycle.
// Latency: a done is accepted in the cycle it is granted and written to its FIFO at the end of
//   that cycle; a leave is written in its decision cycle. rep_room allows a leave decision only
//   while both FIFOs keep room for the one in flight and the slot-free register is empty.
// Handshakes: cs_done (ready is the round-robin grant while the FIFOs have room, no leave is
//   written and no requeue waits), sd_done and sd_rd_drop (FIFO heads), sd_free (register,
//   held until accepted).
`include "bnf_assert.vh"

module bnf_sched_rpt #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer NRR         = 16,
    parameter integer BUF_SLOTS   = 128
) (
    // clock and reset
    input  wire                                                            clk,
    input  wire                                                            rst_n,
    // dones from the channel sequencers, through the done input stage
    input  wire [                                              NUM_CH-1:0] cs_done_valid,
    output wire [                                              NUM_CH-1:0] cs_done_ready,
    input  wire [NUM_CH*((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] cs_done_ce,
    input  wire [                                            NUM_CH*8-1:0] cs_done_status,
    input  wire [                                           NUM_CH*32-1:0] cs_done_data,
    input  wire [                                              NUM_CH-1:0] cs_done_offline,
    input  wire [                                            NUM_CH*4-1:0] cs_done_kind,
    input  wire [                                              NUM_CH-1:0] cs_done_susp_done,
    // the held program or erase of each die (bnf_sched_susp)
    input  wire [                                  NUM_CH*DIES_PER_CH-1:0] s_held,
    input  wire [             NUM_CH*DIES_PER_CH*$clog2(NUM_TAGS+NRR)-1:0] s_entry,
    // the partner's half of a multi-plane done (bnf_sched_pair): its entry
    input  wire [                                              NUM_CH-1:0] pr_sub,
    input  wire [                         NUM_CH*$clog2(NUM_TAGS+NRR)-1:0] pr_sub_entry,
    output wire                                                            dn_sub,
    // the accepted done: any (dn_acc), of an entry (dn_rel), of the operation on the die
    output wire                                                            dn_acc,
    output wire                                                            dn_rel,
    output wire                                                            dn_rq,
    output wire                                                            dn_busy_clr,
    output wire [                                                     3:0] dn_kind,
    output wire                                                            dn_susp_done,
    output wire [                                                     7:0] dn_status,
    output wire                                                            dn_rd_ok,
    output wire [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] dn_die,
    output wire [                                $clog2(NUM_TAGS+NRR)-1:0] dn_entry,
    output wire                                                            dn_offline,
    output wire                                                            dn_online,
    // the decision: a leaving head
    input  wire                                                            ex_leave,
    input  wire [                                $clog2(NUM_TAGS+NRR)-1:0] ex_entry,
    input  wire [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] ex_die,
    output wire                                                            rep_room,
    // a requeue waits in the queues' requeue register: no done is taken meanwhile
    input  wire                                                            rq_busy,
    // die and entry state
    input  wire [             NUM_CH*DIES_PER_CH*$clog2(NUM_TAGS+NRR)-1:0] d_entry,
    input  wire [                                  NUM_CH*DIES_PER_CH-1:0] d_offline,
    input  wire [                                        NUM_TAGS+NRR-1:0] e_abort,
    input  wire [                                    (NUM_TAGS+NRR)*4-1:0] e_kind,
    input  wire [                                            NUM_TAGS-1:0] t_stg_err,
    input  wire [                                            NUM_TAGS-1:0] t_stg_sinc,
    input  wire [                                          NUM_TAGS*8-1:0] t_stg_mask,
    input  wire [                        NUM_TAGS*8*$clog2(BUF_SLOTS)-1:0] t_slots,
    input  wire [                               NRR*$clog2(BUF_SLOTS)-1:0] r_ctx,
    // array operation done to the queue manager
    output wire                                                            sd_done_valid,
    input  wire                                                            sd_done_ready,
    output wire [                                    $clog2(NUM_TAGS)-1:0] sd_done_tag,
    output wire [                                                     7:0] sd_done_status,
    output wire [                                                    31:0] sd_done_data,
    // dropped re-reads to the recovery controller
    output wire                                                            sd_rd_drop_valid,
    input  wire                                                            sd_rd_drop_ready,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] sd_rd_drop_ctx,
    output wire [                                                     7:0] sd_rd_drop_status,
    // slots of a program that leaves without an operation, to the buffer pool
    output wire                                                            sd_free_valid,
    input  wire                                                            sd_free_ready,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] sd_free_slot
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
  localparam integer DONE_W = TAG_W + 8 + 32;

  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 2)

  // ============================================================================================
  // Dones from the sequencers: one channel per cycle, round robin
  // ============================================================================================
  wire [NUM_CH-1:0] dn_gnt;
  wire [CHW-1:0] dn_ch;
  wire done_fifo_ready;
  wire [2:0] done_fifo_count;
  wire drop_fifo_ready;
  wire [2:0] drop_fifo_count;
  wire fr_busy;
  wire dn_room = done_fifo_ready && drop_fifo_ready && !ex_leave && !rq_busy;

  wire [CEW-1:0] dn_ce = cs_done_ce[dn_ch*CEW+:CEW];
  wire dn_is_rr = (dn_entry >= NT_E);
  wire [EW-1:0] dn_rr_full = dn_entry - NT_E;
  wire [RRW-1:0] dn_rr_idx = dn_rr_full[RRW-1:0];

  // A suspend's or resume's done ends no entry. A program's or erase's done for a die whose
  // operation is held by the suspend controller belongs to the held entry; the die's busy bit
  // then belongs to the read on the die.
  wire dn_aux = (dn_kind == OPK_SUSPEND) || (dn_kind == OPK_RESUME);
  wire dn_held = ((dn_kind == OPK_PROGRAM) || (dn_kind == OPK_ERASE)) && s_held[dn_die];

  assign dn_acc = (|cs_done_valid) && dn_room;
  // A requeue done (a first read that gave its die back) ends nothing: its entry goes back to
  // its queue, the die's busy state ends when it is there, and nothing is reported.
  assign dn_rq = dn_acc && !dn_aux && (dn_status == ST_REQUEUE);
  assign dn_rel = dn_acc && !dn_aux && !dn_rq;
  // The partner's half of a multi-plane done ends its entry, not the die's busy state.
  assign dn_sub = pr_sub[dn_ch];
  assign dn_busy_clr = dn_rel && !dn_held && !dn_sub;
  assign dn_kind = cs_done_kind[dn_ch*4+:4];
  assign dn_susp_done = cs_done_susp_done[dn_ch];
  assign dn_status = cs_done_status[dn_ch*8+:8];
  assign dn_die = {dn_ch, dn_ce};
  assign dn_entry     = dn_sub ? pr_sub_entry[dn_ch*EW+:EW] :
                        dn_held ? s_entry[dn_die*EW+:EW] : d_entry[dn_die*EW+:EW];
  assign dn_offline = cs_done_offline[dn_ch];
  // A die reset that ends with OK brings its die back online.
  assign dn_online = !dn_is_rr && e_kind[dn_entry*4+:4] == OPK_RESET && dn_status == ST_OK;

  bnf_arb_rr #(
      .N(NUM_CH)
  ) u_dn_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cs_done_valid & {NUM_CH{dn_room}}),
      .gnt    (dn_gnt),
      .gnt_idx(dn_ch),
      .adv    (dn_acc)
  );

  assign cs_done_ready = dn_gnt & {NUM_CH{dn_room}};
  // A leave is decided only while the slot-free register is empty and no leave is in the
  // decision register (that one may still load it).
  assign rep_room = (done_fifo_count < 3'd3) && (drop_fifo_count < 3'd3) && !fr_busy && !ex_leave;

  // ============================================================================================
  // Reports: a done of a tag entry, a leaving tag entry (drain), a dropped re-read
  // ============================================================================================
  wire           ex_is_rr = (ex_entry >= NT_E);
  wire [ EW-1:0] ex_rr_full = ex_entry - NT_E;
  wire [RRW-1:0] ex_rr_idx = ex_rr_full[RRW-1:0];
  reg  [    7:0] lv_status;

  always @(*) begin
    // The completion precedence of the Interfaces page: ABORTED, DIE_OFFLINE, HOST_RD_ERR (a
    // re-read leaves aborted or on an offline die). An entry that leaves neither aborted nor with
    // a staging error left because its die was offline at the decision, even if a die reset has
    // brought the die back since.
    if (e_abort[ex_entry]) lv_status = ST_ABORTED;
    else if (d_offline[ex_die]) lv_status = ST_DIE_OFFLINE;
    else if (!ex_is_rr && t_stg_err[ex_entry[TAG_W-1:0]])
      lv_status = t_stg_sinc[ex_entry[TAG_W-1:0]] ? ST_STRIPE_INC : ST_HOST_RD_ERR;
    else lv_status = ST_DIE_OFFLINE;
  end

  wire done_wr_dn = dn_rel && !dn_is_rr;
  wire done_wr_lv = ex_leave && !ex_is_rr;
  wire drop_wr_dn = dn_rel && dn_is_rr && (dn_status != ST_OK);
  // A read command's done with OK: its codewords are with the recovery controller.
  assign dn_rd_ok = dn_rel && !dn_is_rr && (e_kind[dn_entry*4+:4] == OPK_READ) &&
                    (dn_status == ST_OK);
  wire drop_wr_lv = ex_leave && ex_is_rr;
  wire [DONE_W-1:0] done_wdata = done_wr_dn ?
      {dn_entry[TAG_W-1:0], dn_status, cs_done_data[dn_ch*32+:32]} :
      {ex_entry[TAG_W-1:0], lv_status, 32'd0};
  // A dropped re-read carries the die's status (TIMEOUT, DIE_OFFLINE) or the leave's.
  wire [CTX_W+8-1:0] drop_wdata = drop_wr_dn ? {r_ctx[dn_rr_idx*CTX_W+:CTX_W], dn_status} :
                                               {r_ctx[ex_rr_idx*CTX_W+:CTX_W], lv_status};
  wire [CTX_W+8-1:0] drop_rdata;
  wire [DONE_W-1:0] done_rdata;

  bnf_fifo_sync #(
      .WIDTH(DONE_W),
      .DEPTH(4)
  ) u_done_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(done_wr_dn || done_wr_lv),
      .wr_ready(done_fifo_ready),
      .wr_data (done_wdata),
      .rd_valid(sd_done_valid),
      .rd_ready(sd_done_ready),
      .rd_data (done_rdata),
      .count   (done_fifo_count)
  );

  assign sd_rd_drop_ctx    = drop_rdata[CTX_W+8-1-:CTX_W];
  assign sd_rd_drop_status = drop_rdata[7:0];
  assign sd_done_tag = done_rdata[DONE_W-1-:TAG_W];
  assign sd_done_status = done_rdata[39:32];
  assign sd_done_data   = done_rdata[31:0];

  bnf_fifo_sync #(
      .WIDTH(CTX_W + 8),
      .DEPTH(4)
  ) u_drop_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(drop_wr_dn || drop_wr_lv),
      .wr_ready(drop_fifo_ready),
      .wr_data (drop_wdata),
      .rd_valid(sd_rd_drop_valid),
      .rd_ready(sd_rd_drop_ready),
      .rd_data (drop_rdata),
      .count   (drop_fifo_count)
  );

  // ============================================================================================
  // Slot free: a program that leaves without an operation after all its codewords were staged
  // (aborted, or its die offline) returns its slots to the pool, one per cycle
  // ============================================================================================
  wire [TAG_W-1:0] ex_tag_e = ex_entry[TAG_W-1:0];
  wire fr_load = ex_leave && !ex_is_rr && (e_kind[ex_entry*4+:4] == OPK_PROGRAM) &&
                 !t_stg_err[ex_tag_e];
  reg [7:0] fr_mask_q;
  reg [8*SLOT_W-1:0] fr_slots_q;
  wire [7:0] fr_low;
  wire [2:0] fr_idx;
  assign fr_busy = |fr_mask_q;

  // Lowest staged codeword still to free
  bnf_arb_prio #(
      .N(8)
  ) u_fr_pick (
      .req    (fr_mask_q),
      .gnt    (fr_low),
      .gnt_idx(fr_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_mask_q <= 8'd0;
    end else if (fr_load) begin
      fr_mask_q <= t_stg_mask[ex_tag_e*8+:8];
    end else if (sd_free_ready) begin
      fr_mask_q <= fr_mask_q & ~fr_low;
    end
  end

  always @(posedge clk) begin
    if (fr_load) fr_slots_q <= t_slots[ex_tag_e*8*SLOT_W+:8*SLOT_W];
  end

  assign sd_free_valid = fr_busy;
  assign sd_free_slot  = fr_slots_q[fr_idx*SLOT_W+:SLOT_W];

  // High bits of the re-read index subtractions are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, dn_rr_full, ex_rr_full};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
