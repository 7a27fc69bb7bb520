// bnf_prbs: PRBS-23 generator for the data randomizer, W sequence bits per cycle.
//
// Function: 23-bit Fibonacci LFSR with state s[22:0] and polynomial x^23 + x^18 + 1. One step
//   outputs s[22] and then shifts: s <= {s[21:0], s[22] ^ s[17]}. out[k] is the output of step k
//   of the W steps that start from the current state (out[0] first), so out shows the next W
//   sequence bits; en advances the state by W steps. load sets the state to seed (a zero seed is
//   replaced by 23'h1, since the all-zero state is a fixed point) and has priority over en.
// Reset: the state resets to 23'h1.
// Timing: out and the advanced state are XOR networks of depth about W/18 over the state
//   register (the feedback taps are 5 apart, so each new bit depends on bits from 18 or more
//   steps earlier).
// Latency: out is combinational from the state register; a load or an advance shows in the
//   next cycle.
`include "bnf_assert.vh"

module bnf_prbs #(
    parameter integer W = 16
) (
    // clock and reset
    input  wire         clk,
    input  wire         rst_n,
    // seed
    input  wire         load,
    input  wire [ 22:0] seed,
    // sequence
    input  wire         en,
    output wire [W-1:0] out
);

  localparam integer SW = 23;
  localparam [SW-1:0] STATE_ONE = 23'h1;

  `BNF_ELAB_CHECK(g_chk_w, W >= 1)

  reg [SW-1:0] pr_state_q;
  reg [SW-1:0] pr_state_adv;
  reg [W-1:0] pr_out;
  wire [SW-1:0] pr_seed_fixed;
  reg [SW-1:0] pr_state_nxt;

  // W steps from the current state: the output bits and the state after them.
  integer k;
  always @* begin
    pr_state_adv = pr_state_q;
    for (k = 0; k < W; k = k + 1) begin
      pr_out[k]    = pr_state_adv[SW-1];
      pr_state_adv = {pr_state_adv[SW-2:0], pr_state_adv[22] ^ pr_state_adv[17]};
    end
  end

  assign pr_seed_fixed = (seed == {SW{1'b0}}) ? STATE_ONE : seed;

  always @* begin
    if (load) begin
      pr_state_nxt = pr_seed_fixed;
    end else if (en) begin
      pr_state_nxt = pr_state_adv;
    end else begin
      pr_state_nxt = pr_state_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_state_q <= STATE_ONE;
    end else begin
      pr_state_q <= pr_state_nxt;
    end
  end

  assign out = pr_out;

endmodule
