// bnf_chseq_ctx_swp: read-level sweep registers of one sequencer engine.
//
// Function: for an OPK_SWEEP operation (specification: "Read-level tracking", "Sweep command")
//   holds the number of reads n (sweep_num taken when the engine loads the sweep, values above
//   8 taken as 8), the index k of the read in progress (0 at the sweep's start and at each retry
//   from the start), the abort mark (the queue manager's abort broadcast naming the engine's
//   tag), and the valley result (status and completion word 1) that ends the sweep.
// Handshakes: none; the engine's flow decisions pulse sw_first, sw_adv; sw_res_valid is a pulse
//   taken only while the engine waits in CX_SWRES (sw_wait).
// Latency: registers; sw_last and sw_none are 4-bit compares of registers.
// Timing: the abort compare is one TAG_W-bit equality into the mark register.
`include "bnf_assert.vh"

module bnf_chseq_ctx_swp #(
    parameter integer NUM_TAGS = 64
) (
    // clock and reset
    input  wire                        clk,
    input  wire                        rst_n,
    // operation load and the engine's operation
    input  wire                        ld,
    input  wire [                 3:0] cfg_rlt_num,
    input  wire                        busy,
    input  wire [                 3:0] kind,
    input  wire [$clog2(NUM_TAGS)-1:0] tag,
    // abort broadcast
    input  wire                        qm_abort_valid,
    input  wire [$clog2(NUM_TAGS)-1:0] qm_abort_tag,
    // flow decisions
    input  wire                        sw_first,
    input  wire                        sw_adv,
    // valley result, while waiting in CX_SWRES
    input  wire                        sw_wait,
    input  wire                        sw_res_valid,
    input  wire [                 7:0] sw_res_status,
    input  wire [                31:0] sw_res_w1,
    // sweep state
    output wire                        sw_is,
    output wire [                 3:0] sw_n,
    output wire [                 2:0] sw_k,
    output wire                        sw_last,
    output wire                        sw_none,
    output wire                        sw_abt,
    output wire [                 7:0] sw_status,
    output wire [                31:0] sw_w1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 2)

  reg  [ 3:0] sw_n_q;
  reg  [ 2:0] sw_k_q;
  reg         sw_abt_q;
  reg  [ 7:0] sw_status_q;
  reg  [31:0] sw_w1_q;
  wire [ 3:0] sw_n_ld;

  assign sw_n_ld = (cfg_rlt_num > 4'd8) ? 4'd8 : cfg_rlt_num;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_n_q <= 4'd0;
      sw_k_q <= 3'd0;
    end else begin
      if (ld) begin
        sw_n_q <= sw_n_ld;
      end
      if (ld || sw_first) begin
        sw_k_q <= 3'd0;
      end else if (sw_adv) begin
        sw_k_q <= sw_k_q + 3'd1;
      end
    end
  end

  // An abort broadcast for the engine's tag while it holds a sweep: the sweep stops at its next
  // read boundary. The mark is cleared when the next operation loads.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_abt_q <= 1'b0;
    end else if (ld) begin
      sw_abt_q <= 1'b0;
    end else if (busy && (kind == OPK_SWEEP) && qm_abort_valid && (qm_abort_tag == tag)) begin
      sw_abt_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_status_q <= ST_OK;
      sw_w1_q     <= 32'd0;
    end else if (ld) begin
      sw_status_q <= ST_OK;
      sw_w1_q     <= 32'd0;
    end else if (sw_wait && sw_res_valid) begin
      sw_status_q <= sw_res_status;
      sw_w1_q     <= sw_res_w1;
    end
  end

  assign sw_is     = (kind == OPK_SWEEP);
  assign sw_n      = sw_n_q;
  assign sw_k      = sw_k_q;
  assign sw_last   = ({1'b0, sw_k_q} + 4'd1 >= sw_n_q);
  assign sw_none   = (sw_n_q == 4'd0);
  assign sw_abt    = sw_abt_q;
  assign sw_status = sw_status_q;
  assign sw_w1     = sw_w1_q;

endmodule
