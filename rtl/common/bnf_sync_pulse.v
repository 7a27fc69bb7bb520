// bnf_sync_pulse: toggle pulse synchronizer between two unrelated clocks.
//
// Function: each src_clk cycle with src_pulse high flips a source toggle flop; the toggle level
//   crosses through bnf_sync_bit into dst_clk, and a change of the synchronized level gives one
//   dst_clk cycle of dst_pulse.
// Latency: STAGES + 1 dst_clk cycles from the source edge, plus up to one dst_clk period of
//   sampling uncertainty.
// Rule: pulses must be at least STAGES + 2 destination cycles apart (the toggle level must be
//   stable long enough to be sampled); closer pulses may merge and are flagged by the checker.
// Reset: both sides reset their flops to zero and must be reset together.
`include "bnf_assert.vh"

module bnf_sync_pulse #(
    parameter integer STAGES = 2
) (
    // source domain
    input  wire src_clk,
    input  wire src_rst_n,
    input  wire src_pulse,
    // destination domain
    input  wire dst_clk,
    input  wire dst_rst_n,
    output wire dst_pulse
);

  `BNF_ELAB_CHECK(g_chk_stages, STAGES >= 2)

  reg  src_tgl_q;
  wire src_tgl_nxt;
  wire dst_tgl_sync;
  reg  dst_tgl_q;

  // Source toggle: registered so that only a flop output crosses the domain boundary.
  assign src_tgl_nxt = src_tgl_q ^ src_pulse;

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_tgl_q <= 1'b0;
    end else begin
      src_tgl_q <= src_tgl_nxt;
    end
  end

  bnf_sync_bit #(
      .WIDTH    (1),
      .STAGES   (STAGES),
      .RESET_VAL(1'b0)
  ) u_sync_tgl (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_tgl_q),
      .q    (dst_tgl_sync)
  );

  // Destination edge detect: dst_tgl_q holds the last level seen.
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_tgl_q <= 1'b0;
    end else begin
      dst_tgl_q <= dst_tgl_sync;
    end
  end

  assign dst_pulse = dst_tgl_sync ^ dst_tgl_q;

endmodule
