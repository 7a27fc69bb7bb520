// bnf_chseq_ctx_susp: suspend bookkeeping of one sequencer engine.
//
// Function: remembers that a suspend op waits to be resolved for the engine's program or erase
//   (sp_pend), that the suspend command has been issued (sp_run; cleared when the suspend is
//   resolved or abandoned for a time-out reset) and that it has gone to the bus at least once
//   for this suspend op (sp_sent: never withdrawn then), that the operation finished before it
//   could be suspended (sp_fin), that the suspend was withdrawn because no read waited for the
//   die any more (sp_wd: the suspend op's done is ABORTED), that the die was reset while the
//   operation was suspended (sp_lost), and which aux done (suspend or resume op, its tag, the
//   state after it) the engine owes. sp_hold is the engine's hold on the channel's data grants:
//   sp_ready (ready to act on the suspend) of the cycle before (specification: "Channel
//   sequencer", "Suspend and resume", "Arbitration and interleaving").
// Handshakes: none; the engine's flow decisions drive the set and clear inputs, one per event.
// Latency: registers; sp_hold follows sp_ready by one cycle.
// Timing: flag registers with one-level set/clear logic.
`include "bnf_assert.vh"

module bnf_chseq_ctx_susp #(
    parameter integer NUM_TAGS = 64
) (
    // clock and reset
    input  wire                        clk,
    input  wire                        rst_n,
    // suspend op load, aux done accepted
    input  wire                        susp_ld,
    input  wire                        sp_aux_ack,
    // flow events
    input  wire                        sp_run_set,
    input  wire                        sp_resolved,
    input  wire                        sp_finished,
    input  wire                        sp_abort,
    input  wire                        sp_finish,
    input  wire                        sp_wd_set,
    input  wire                        sp_lost_set,
    // the engine is ready to act on its suspend (its main busy wait, suspend not issued)
    input  wire                        sp_ready,
    input  wire                        sp_aux,
    input  wire                        sp_aux_res_nxt,
    input  wire [                 3:0] sp_aux_ret_nxt,
    // tag of the suspend or resume op
    input  wire                        sp_tag_ld,
    input  wire [$clog2(NUM_TAGS)-1:0] aux_tag,
    // state
    output wire                        sp_pend,
    output wire                        sp_run,
    output wire                        sp_sent,
    output wire                        sp_hold,
    output wire                        sp_fin,
    output wire                        sp_wd,
    output wire                        sp_lost,
    output wire                        sp_aux_res,
    output wire [                 3:0] sp_aux_ret,
    output wire [$clog2(NUM_TAGS)-1:0] sp_aux_tag
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_chseq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAG_W = $clog2(NUM_TAGS);

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 2)

  reg             sp_pend_q;  // a suspend op waits to be resolved
  reg             sp_run_q;  // the suspend command has been issued
  reg             sp_sent_q;  // the suspend command was issued once for this suspend op
  reg             sp_hold_q;  // ready to act on the suspend in the cycle before
  reg             sp_fin_q;  // the operation finished before it was suspended
  reg             sp_wd_q;  // the suspend was withdrawn: no command was sent
  reg             sp_lost_q;  // the die was reset while suspended
  reg             sp_aux_res_q;  // the pending aux done is a resume (else a suspend)
  reg [      3:0] sp_aux_ret_q;  // state after the aux done
  reg [TAG_W-1:0] sp_aux_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_pend_q <= 1'b0;
    end else if (susp_ld) begin
      sp_pend_q <= 1'b1;
    end else if (sp_aux_ack && !sp_aux_res_q) begin
      sp_pend_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_run_q <= 1'b0;
    end else if (sp_run_set) begin
      sp_run_q <= 1'b1;
    end else if (sp_resolved || sp_finished || sp_abort) begin
      sp_run_q <= 1'b0;
    end
  end

  // Set when the suspend command is issued (nothing stops its segment from reaching the bus
  // then). A suspend sent once, then abandoned for a time-out reset (an erase retried with its
  // suspend unresolved), is sent again on the retry whatever the read-waiting flag: the
  // operation's one suspend has been spent. Cleared only by the next suspend op.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_sent_q <= 1'b0;
    end else if (susp_ld) begin
      sp_sent_q <= 1'b0;
    end else if (sp_run_set) begin
      sp_sent_q <= 1'b1;
    end
  end

  // Reloaded every cycle: the hold ends the cycle after the engine leaves its busy wait or its
  // suspend conditions end, so it never outlives the decision.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_hold_q <= 1'b0;
    end else begin
      sp_hold_q <= sp_ready;
    end
  end

  // sp_wd is read only in the withdrawn suspend's aux done; the engine enters CX_DONE_AUX again
  // only after the next suspend op, whose load clears it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_fin_q  <= 1'b0;
      sp_wd_q   <= 1'b0;
      sp_lost_q <= 1'b0;
    end else if (susp_ld) begin
      sp_fin_q  <= 1'b0;
      sp_wd_q   <= 1'b0;
      sp_lost_q <= 1'b0;
    end else begin
      if (sp_finish && sp_pend_q) begin
        sp_fin_q <= 1'b1;
      end
      if (sp_wd_set) begin
        sp_wd_q <= 1'b1;
      end
      if (sp_lost_set) begin
        sp_lost_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_aux_res_q <= 1'b0;
      sp_aux_ret_q <= CX_DONE;
    end else if (sp_aux) begin
      sp_aux_res_q <= sp_aux_res_nxt;
      sp_aux_ret_q <= sp_aux_ret_nxt;
    end else if (sp_finish && sp_pend_q) begin
      sp_aux_res_q <= 1'b0;
      sp_aux_ret_q <= CX_DONE;
    end
  end

  always @(posedge clk) begin
    if (sp_tag_ld) begin
      sp_aux_tag_q <= aux_tag;
    end
  end

  assign sp_pend    = sp_pend_q;
  assign sp_run     = sp_run_q;
  assign sp_sent    = sp_sent_q;
  assign sp_hold    = sp_hold_q;
  assign sp_fin     = sp_fin_q;
  assign sp_wd      = sp_wd_q;
  assign sp_lost    = sp_lost_q;
  assign sp_aux_res = sp_aux_res_q;
  assign sp_aux_ret = sp_aux_ret_q;
  assign sp_aux_tag = sp_aux_tag_q;

endmodule
