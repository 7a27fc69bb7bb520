// bnf_sync_bit: multi-flop synchronizer for levels and Gray codes.
//
// Function: each of the WIDTH bits of d passes through STAGES flops clocked by clk; the bits are
//   independent, so a multi-bit d must be a level vector or a Gray code that changes by at most
//   one bit between source updates. The first flop of each bit may go metastable; the later
//   stages give it STAGES-1 cycles to resolve.
// Latency: STAGES clk cycles from a stable d to q.
// Reset: rst_n (active-low, asynchronous) loads RESET_VAL into every stage.
// Timing: the path into sy_stage_q[0] comes from another clock domain and is constrained as a
//   clock-domain crossing (maximum delay of one destination period, no setup/hold analysis).
`include "bnf_assert.vh"

module bnf_sync_bit #(
    parameter integer             WIDTH     = 1,
    parameter integer             STAGES    = 2,
    parameter         [WIDTH-1:0] RESET_VAL = {WIDTH{1'b0}}
) (
    // destination clock and reset
    input  wire             clk,
    input  wire             rst_n,
    // asynchronous input, synchronized output
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  `BNF_ELAB_CHECK(g_chk_width, WIDTH >= 1)
  `BNF_ELAB_CHECK(g_chk_stages, STAGES >= 2)

  // Stage s of bit vector d sits in sy_stage_q[s*WIDTH +: WIDTH]; stage 0 samples d.
  reg  [STAGES*WIDTH-1:0] sy_stage_q;
  wire [STAGES*WIDTH-1:0] sy_stage_nxt;

  assign sy_stage_nxt = {sy_stage_q[(STAGES-1)*WIDTH-1:0], d};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_stage_q <= {STAGES{RESET_VAL}};
    end else begin
      sy_stage_q <= sy_stage_nxt;
    end
  end

  assign q = sy_stage_q[STAGES*WIDTH-1-:WIDTH];

endmodule
