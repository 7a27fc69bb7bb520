// bnf_sched_susp: the die scheduler's suspend controller, one state per die (the Die scheduler
// page, "Suspend and resume").
//
// Function: follows each die's program or erase from its issue to its done; requests
//   OPK_SUSPEND (sp_req, sp_res = 0) when an eligible read waits for a die busy with a program
//   or erase not yet suspended, OPK_RESUME (sp_res = 1) at the read or time limit, with no read
//   at the die's read-queue heads or with the die offline, and no read on the die. Holds the
//   suspended operation's entry (s_held, s_entry) for its done; a suspend's done with ABORTED
//   (withdrawn by the sequencer) gives it back to the die (sp_restore), the operation not
//   suspended. Keeps the die from programs, erases and maintenance while suspended (sp_no_pe)
//   and, after a suspended operation ended, from aging them (sp_no_age) until the reads accepted
//   up to then are issued (sp_rdf_mark, rdf_wait: marks in bnf_sched_ent). Reports accepted
//   suspend dones but withdrawn ones on sd_perf_susp_*; sp_go confirms a decision (a stale one
//   is dropped).
// Latency: sp_req is a register of the state, which changes at the end of the decision or done
//   cycle; the pick stages hold a channel three cycles after a decision, so a request is fresh
//   when it is picked again. sp_restore is in the done's cycle; sp_rdf_mark one cycle after the
//   done; rdf_wait covers the cycles after it. The event pulse is one cycle after the done.
// Handshakes: none (sd_perf_susp_* is a pulse).
`include "bnf_assert.vh"

module bnf_sched_susp #(
    parameter integer NDIE = 32,
    parameter integer NE   = 80
) (
    // clock and reset
    input  wire                       clk,
    input  wire                       rst_n,
    // configuration
    input  wire                       cfg_susp_en,
    input  wire [                7:0] cfg_susp_reads,
    input  wire [               15:0] cfg_susp_time,
    // die state (bnf_sched_queue, bnf_sched_pick)
    input  wire [           NDIE-1:0] d_busy,
    input  wire [           NDIE-1:0] d_offline,
    input  wire [NDIE*$clog2(NE)-1:0] d_entry,
    // a read waits at a read-queue head (S1); a read is at a head, one to leave included (S4)
    input  wire [           NDIE-1:0] rd_wait,
    input  wire [           NDIE-1:0] rd_head,
    input  wire [           NDIE-1:0] rd_rcv,
    // a read marked by sp_rdf_mark is queued (bnf_sched_ent, registered)
    input  wire [           NDIE-1:0] rdf_wait,
    // the decision: an issue (with the entry's kind) or a suspend or resume
    input  wire                       ex_issue,
    input  wire                       ex_aux,
    input  wire                       ex_aux_res,
    input  wire [   $clog2(NDIE)-1:0] ex_die,
    input  wire [                3:0] ex_kind,
    // an accepted done
    input  wire                       dn_acc,
    input  wire [   $clog2(NDIE)-1:0] dn_die,
    input  wire [                3:0] dn_kind,
    input  wire                       dn_susp_done,
    input  wire [                7:0] dn_status,
    // requests to the pick stages
    output wire [           NDIE-1:0] sp_req,
    output wire [           NDIE-1:0] sp_res,
    output wire [NDIE*$clog2(NE)-1:0] sp_entry,
    output wire [           NDIE-1:0] sp_no_pe,
    output wire [           NDIE-1:0] sp_no_age,
    output wire [           NDIE-1:0] sp_rdf_mark,
    output wire [           NDIE-1:0] sp_no_op,
    output wire                       sp_go,
    output wire                       sp_busy_clr,
    // a withdrawn suspend's done (per die): the die is busy again with its held entry, s_entry
    output wire [           NDIE-1:0] sp_restore,
    // the held operation, for the done routing
    output wire [           NDIE-1:0] s_held,
    output wire [NDIE*$clog2(NE)-1:0] s_entry,
    // suspend events to the register file
    output reg                        sd_perf_susp_valid,
    output reg  [   $clog2(NDIE)-1:0] sd_perf_susp_die,
    output reg                        sd_perf_susp_cross
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EW = $clog2(NE);
  localparam integer DIE_W = $clog2(NDIE);

  `BNF_ELAB_CHECK(g_chk_dies, NDIE >= 2 && (NDIE & (NDIE - 1)) == 0)

  wire       ex_is_pe = (ex_kind == OPK_PROGRAM) || (ex_kind == OPK_ERASE);
  wire       ex_is_rd = (ex_kind == OPK_READ);
  wire       dn_is_pe = (dn_kind == OPK_PROGRAM) || (dn_kind == OPK_ERASE);
  wire       dn_is_susp = (dn_kind == OPK_SUSPEND);
  // The sequencer answers a suspend with OK, or with ABORTED when it withdrew the suspend
  // before sending the command (no read waited for the die any more): the operation goes on in
  // its busy wait and its one suspend is not spent (S2).
  wire       dn_wd = (dn_status == ST_ABORTED);
  wire       dn_is_res = (dn_kind == OPK_RESUME);

  // Time base of the suspend time limit: one tick every 64 cycles
  reg  [5:0] tk_pre_q;
  wire       tick = (tk_pre_q == 6'd63);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_pre_q <= 6'd0;
    end else begin
      tk_pre_q <= tk_pre_q + 6'd1;
    end
  end

  reg  [NDIE-1:0] pe_q;  // a program or erase is issued and its done has not come
  reg  [NDIE-1:0] used_q;  // it has been suspended (at most once; a withdrawal undoes it)
  reg  [NDIE-1:0] held_q;  // its entry is held here, not by the die
  reg  [NDIE-1:0] swait_q;  // the suspend's done has not come
  reg  [NDIE-1:0] susp_q;  // held by the sequencer: needs a resume
  reg  [NDIE-1:0] rwait_q;  // the resume's done has not come
  // A suspended operation's done was taken in the last cycle: the die's reads are marked now.
  reg  [NDIE-1:0] rdf_end_q;
  reg  [NDIE-1:0] fin_q;  // the suspend found the operation finishing: its done is due
  // The die has not been busy in the last cycle either: a read's done releases its same-block
  // successor one cycle after it frees the die, and the read-waiting register follows one
  // cycle later, so "no read waiting" is trusted only on a die that has been idle two cycles.
  reg  [NDIE-1:0] quiet_q;
  reg  [NDIE-1:0] req_q;
  reg  [NDIE-1:0] res_q;
  wire [NDIE-1:0] res_now;  // a resume is due now (the request's condition, unregistered)

  genvar gd;
  generate
    for (gd = 0; gd < NDIE; gd = gd + 1) begin : g_die
      wire [DIE_W-1:0] die_id = gd[DIE_W-1:0];
      wire ex_me = ex_die == die_id;
      wire dn_me = dn_acc && (dn_die == die_id);
      wire is_issue_pe = ex_issue && ex_me && ex_is_pe;
      wire is_issue_rd = ex_issue && ex_me && ex_is_rd;
      wire is_susp = sp_go && !ex_aux_res && ex_me;
      wire is_res = sp_go && ex_aux_res && ex_me;
      wire want_susp;
      wire want_res;
      wire at_limit;
      reg [7:0] nrd_q;  // reads issued since the suspend
      reg [15:0] tmr_q;  // ticks since the suspend
      reg [EW-1:0] s_entry_q;

      // Control state. A done is applied after a decision of the same cycle: a suspend issued
      // in the cycle of the operation's own done holds nothing (its done will say susp_done).
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pe_q[gd]      <= 1'b0;
          used_q[gd]    <= 1'b0;
          held_q[gd]    <= 1'b0;
          swait_q[gd]   <= 1'b0;
          susp_q[gd]    <= 1'b0;
          rwait_q[gd]   <= 1'b0;
          rdf_end_q[gd] <= 1'b0;
          fin_q[gd]     <= 1'b0;
          quiet_q[gd]   <= 1'b0;
          nrd_q         <= 8'd0;
          tmr_q         <= 16'd0;
        end else begin
          if (is_issue_pe) begin
            pe_q[gd]   <= 1'b1;
            used_q[gd] <= 1'b0;
          end
          if (is_issue_rd && held_q[gd] && (nrd_q != 8'hFF)) nrd_q <= nrd_q + 8'd1;
          if (tick && held_q[gd] && (tmr_q != 16'hFFFF)) tmr_q <= tmr_q + 16'd1;
          if (is_susp) begin
            used_q[gd]  <= 1'b1;
            held_q[gd]  <= 1'b1;
            swait_q[gd] <= 1'b1;
            nrd_q       <= 8'd0;
            tmr_q       <= 16'd0;
          end
          if (is_res) begin
            held_q[gd]  <= 1'b0;
            susp_q[gd]  <= 1'b0;
            rwait_q[gd] <= 1'b1;
          end
          if (dn_me && dn_is_susp) begin
            swait_q[gd] <= 1'b0;
            if (dn_wd) begin
              // Withdrawn: the entry goes back to the die (sp_restore); the operation can be
              // suspended by a later read.
              held_q[gd] <= 1'b0;
              used_q[gd] <= 1'b0;
            end else begin
              if (!dn_susp_done && held_q[gd]) susp_q[gd] <= 1'b1;
              if (dn_susp_done && held_q[gd]) fin_q[gd] <= 1'b1;
            end
          end
          if (dn_me && dn_is_res) rwait_q[gd] <= 1'b0;
          if (dn_me && dn_is_pe) begin
            pe_q[gd]   <= 1'b0;
            used_q[gd] <= 1'b0;
            held_q[gd] <= 1'b0;
            susp_q[gd] <= 1'b0;
            fin_q[gd]  <= 1'b0;
          end
          rdf_end_q[gd] <= dn_me && dn_is_pe && used_q[gd];
          quiet_q[gd]   <= !d_busy[gd];
        end
      end

      always @(posedge clk) begin
        if (is_susp) s_entry_q <= d_entry[gd*EW+:EW];
      end

      // Requests (registered)
      assign at_limit = (nrd_q >= cfg_susp_reads) || (tmr_q >= cfg_susp_time);
      assign want_susp = cfg_susp_en && pe_q[gd] && !used_q[gd] && d_busy[gd] &&
                         !swait_q[gd] && !rwait_q[gd] && rd_wait[gd] && !d_offline[gd];
      assign want_res = susp_q[gd] && held_q[gd] && !swait_q[gd] && !rwait_q[gd] &&
                        !d_busy[gd] && (at_limit || (!rd_head[gd] && !rd_rcv[gd] && quiet_q[gd]) ||
                        d_offline[gd]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_q[gd] <= 1'b0;
          res_q[gd] <= 1'b0;
        end else begin
          req_q[gd] <= want_susp || want_res;
          res_q[gd] <= want_res;
        end
      end

      assign res_now[gd] = want_res;
      // The die takes its held entry back in the cycle the withdrawal is taken, as swait clears,
      // so that no candidate stage sees the die free in between. A withdrawal comes only while
      // the entry is held (the sequencer withdraws only from the operation's busy wait, before
      // the operation's done); without one it moves nothing.
      assign sp_restore[gd] = dn_me && dn_is_susp && dn_wd && held_q[gd];
      assign sp_entry[gd*EW+:EW] = res_q[gd] ? s_entry_q : d_entry[gd*EW+:EW];
      assign s_entry[gd*EW+:EW] = s_entry_q;
    end
  endgenerate

  assign sp_req      = req_q;
  assign sp_res      = res_q;
  assign sp_no_pe    = held_q | swait_q | rwait_q;
  // Reads first after a suspended operation's end: no program or erase of the die ages while a
  // read accepted up to that end is still queued (S9).
  assign sp_no_age   = rdf_end_q | rdf_wait;
  assign sp_rdf_mark = rdf_end_q;
  // No operation at all from the suspend to its done (the reads start once the sequencer holds
  // the operation, so none is in flight when the suspend turns out to cross the operation's
  // end), nor after a crossing until the operation's own done: the reads that waited start once
  // both dones are in.
  assign sp_no_op    = fin_q | swait_q;
  assign s_held      = held_q;
  // A decision taken on a request that the last cycles have made stale is dropped: a suspend
  // whose operation has ended (its done accepted before the decision) or whose read has left
  // (the read-waiting register has cleared since the request); a resume whose condition
  // no longer holds (a read on the die, or a read that has become eligible since: a read's
  // done releases a same-block successor one cycle after it frees the die). A suspend decided
  // in the cycle of the operation's own done goes out; the sequencer answers it with
  // susp_done = 1.
  assign sp_go       = ex_aux && (ex_aux_res ? res_now[ex_die] : (pe_q[ex_die] && rd_wait[ex_die]));
  assign sp_busy_clr = sp_go && !ex_aux_res;

  // Suspend events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_perf_susp_valid <= 1'b0;
    end else begin
      sd_perf_susp_valid <= dn_acc && dn_is_susp && !dn_wd;
    end
  end

  always @(posedge clk) begin
    if (dn_acc && dn_is_susp && !dn_wd) begin
      sd_perf_susp_die   <= dn_die;
      sd_perf_susp_cross <= dn_susp_done;
    end
  end

endmodule
