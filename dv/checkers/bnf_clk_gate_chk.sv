// bnf_clk_gate_chk: bound checker of bnf_clk_gate.
//
// Checks that gclk is low while clk is low, and that during each high phase of clk gclk equals
// the value of en || test_mode at the rising edge (no glitch, whole pulses only). The cell has no
// reset, so checking starts two clock edges into the simulation.
module bnf_clk_gate_chk (
    input logic clk,
    input logic en,
    input logic test_mode,
    input logic gclk
);

  import bnf_chk_pkg::chk_fail;

  logic [1:0] warm_q;

  initial warm_q = 2'd0;
  logic active;
  logic en_at_rise;

  assign active = (warm_q == 2'd2);

  always @(posedge clk) begin
    if (!active) begin
      warm_q <= warm_q + 2'd1;
    end
    en_at_rise <= en || test_mode;
  end

  a_low_phase :
  assert property (@(posedge clk) active |-> !gclk)
  else chk_fail($sformatf("%m: gclk high while clk is low"));

  a_high_phase :
  assert property (@(negedge clk) active |-> gclk == en_at_rise)
  else chk_fail($sformatf("%m: gclk %0b in a high phase, enable was %0b", gclk, en_at_rise));

  a_no_x :
  assert property (@(negedge clk) active |-> !$isunknown(gclk))
  else chk_fail($sformatf("%m: unknown gclk"));

endmodule

bind bnf_clk_gate bnf_clk_gate_chk u_bnf_clk_gate_chk (
    .clk      (clk),
    .en       (en),
    .test_mode(test_mode),
    .gclk     (gclk)
);
