// bnf_clk_gate: integrated clock gate wrapper.
//
// Function: gclk = clk && en_latched, where en_latched follows en || test_mode while clk is low
//   and holds while clk is high, so gclk has no glitch and starts and stops on whole pulses.
//   test_mode forces the clock on for scan.
// Timing: en (and test_mode) must settle before the rising edge of clk, like a flop input; the
//   gated clock is delayed by one AND gate (or by the ICG cell).
// Mapping: by default a behavioural model with a level-sensitive latch, the one intended latch
//   in the design (elaboration checks allow it in bnf_clk_gate only). With BNF_ASAP7 defined,
//   the ASAP7 integrated clock gate cell ICGx1_ASAP7_75t_R (CLK, ENA, SE, GCLK).
`include "bnf_assert.vh"

module bnf_clk_gate (
    // clock in
    input  wire clk,
    // enable, scan force
    input  wire en,
    input  wire test_mode,
    // gated clock
    output wire gclk
);

`ifdef BNF_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_mode),
      .GCLK(gclk)
  );
`else
  reg  cg_en_latch;
  wire cg_en_any;

  assign cg_en_any = en || test_mode;

  // Transparent while clk is low: the intended latch.
  always @* begin
    if (!clk) begin
      cg_en_latch = cg_en_any;
    end
  end

  assign gclk = clk && cg_en_latch;
`endif

endmodule
