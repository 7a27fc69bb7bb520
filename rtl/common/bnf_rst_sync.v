// bnf_rst_sync: reset synchronizer, asynchronous assert and synchronous deassert.
//
// Function: rst_n_in low clears all STAGES flops at once (asynchronously) and drives rst_n_out
//   low; after rst_n_in rises, a one shifts through the chain and rst_n_out rises on the
//   STAGES-th rising edge of clk. The first flop samples a constant one, so only its reset
//   release can be metastable; the later stages resolve it.
// test_mode: rst_n_out follows rst_n_in directly, so scan can control every reset from the pin.
// Latency: assert immediate; deassert STAGES clk cycles.
`include "bnf_assert.vh"

module bnf_rst_sync #(
    parameter integer STAGES = 2
) (
    // destination clock
    input  wire clk,
    // asynchronous reset in, scan bypass
    input  wire rst_n_in,
    input  wire test_mode,
    // synchronized reset out
    output wire rst_n_out
);

  `BNF_ELAB_CHECK(g_chk_stages, STAGES >= 2)

  reg  [STAGES-1:0] rs_chain_q;
  wire [STAGES-1:0] rs_chain_nxt;

  assign rs_chain_nxt = {rs_chain_q[STAGES-2:0], 1'b1};

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rs_chain_q <= {STAGES{1'b0}};
    end else begin
      rs_chain_q <= rs_chain_nxt;
    end
  end

  assign rst_n_out = test_mode ? rst_n_in : rs_chain_q[STAGES-1];

endmodule
