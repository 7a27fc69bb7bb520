// bnf_rcv_disp: queue dispatcher of the recovery controller.
//
// Function: pops a context id from its queue (stage 1), reads the context's fields through
//   rd_idx / rd_data in the next cycle and holds them as the job (stage 2) until job_ready. A
//   context marked aborted is held as a drop instead (dd_valid, to the event pipeline). A job
//   is formed only when ld_ok (the parent's resource check, e.g. a decoder credit); ld_sel is
//   captured with it (the parent's choice of unit) and kept stable on job_sel.
// Handshakes: q_pop is the FIFO read; job_valid and dd_valid come from registers and are held
//   until their ready.
// Latency: queue head to job_valid 2 cycles; one job per cycle when job_ready stays high.
`include "bnf_assert.vh"
module bnf_rcv_disp #(
    parameter integer CTX_W = 7,
    parameter integer PW    = 8,
    parameter integer SELW  = 1
) (
    // clock and reset
    input  wire             clk,
    input  wire             rst_n,
    // queue head
    input  wire             q_valid,
    input  wire [CTX_W-1:0] q_ctx,
    output wire             q_pop,
    // context read for the popped id
    output wire [CTX_W-1:0] rd_idx,
    input  wire [   PW-1:0] rd_data,
    input  wire             rd_aborted,
    // resource check and choice of the parent
    input  wire             ld_ok,
    input  wire [ SELW-1:0] ld_sel,
    // job
    output wire             job_valid,
    input  wire             job_ready,
    output wire [CTX_W-1:0] job_ctx,
    output wire [   PW-1:0] job_data,
    output wire [ SELW-1:0] job_sel,
    // drop of an aborted context
    output wire             dd_valid,
    input  wire             dd_ready,
    output wire [CTX_W-1:0] dd_ctx
);
  `BNF_ELAB_CHECK(g_chk_w, CTX_W >= 1 && PW >= 1 && SELW >= 1)

  reg              dp_s1_valid_q;
  reg  [CTX_W-1:0] dp_s1_ctx_q;
  reg              dp_s2_valid_q;
  reg              dp_s2_drop_q;
  reg  [CTX_W-1:0] dp_s2_ctx_q;
  reg  [   PW-1:0] dp_s2_data_q;
  reg  [ SELW-1:0] dp_s2_sel_q;
  wire             dp_s2_done;
  wire             dp_s2_free;
  wire             dp_move;

  // Stage 2 frees when its job or drop is taken; stage 1 moves into it when free and the parent
  // has the resource (a drop needs none).
  assign dp_s2_done = dp_s2_valid_q && (dp_s2_drop_q ? dd_ready : job_ready);
  assign dp_s2_free = !dp_s2_valid_q || dp_s2_done;
  assign dp_move    = dp_s1_valid_q && dp_s2_free && (rd_aborted || ld_ok);
  assign q_pop      = q_valid && (!dp_s1_valid_q || dp_move);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_s1_valid_q <= 1'b0;
      dp_s2_valid_q <= 1'b0;
    end else begin
      if (q_pop) begin
        dp_s1_valid_q <= 1'b1;
      end else if (dp_move) begin
        dp_s1_valid_q <= 1'b0;
      end
      if (dp_move) begin
        dp_s2_valid_q <= 1'b1;
      end else if (dp_s2_done) begin
        dp_s2_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (q_pop) begin
      dp_s1_ctx_q <= q_ctx;
    end
    if (dp_move) begin
      dp_s2_ctx_q  <= dp_s1_ctx_q;
      dp_s2_drop_q <= rd_aborted;
      dp_s2_data_q <= rd_data;
      dp_s2_sel_q  <= ld_sel;
    end
  end

  assign rd_idx    = dp_s1_ctx_q;
  assign job_valid = dp_s2_valid_q && !dp_s2_drop_q;
  assign job_ctx   = dp_s2_ctx_q;
  assign job_data  = dp_s2_data_q;
  assign job_sel   = dp_s2_sel_q;
  assign dd_valid  = dp_s2_valid_q && dp_s2_drop_q;
  assign dd_ctx    = dp_s2_ctx_q;

endmodule
