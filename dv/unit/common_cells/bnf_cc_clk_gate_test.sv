// bnf_cc_clk_gate_test: bnf_clk_gate. A random enable (and test_mode) that changes right after
// the rising edge or in the low phase; the gated clock must give one full pulse in exactly
// the cycles where en || test_mode was high at the rising edge, and no other edge.
module bnf_cc_clk_gate_test (
    input logic clk,
    input logic start
);

  localparam int CYCLES = 3000;

  logic en;
  logic test_mode;
  logic gclk;
  int unsigned gclk_rises = 0;
  int unsigned gclk_falls = 0;

  bnf_clk_gate u_dut (
      .clk      (clk),
      .en       (en),
      .test_mode(test_mode),
      .gclk     (gclk)
  );

  always @(posedge gclk) gclk_rises++;
  always @(negedge gclk) gclk_falls++;

  initial begin
    static int unsigned expected = 0;
    en        = 1'b0;
    test_mode = 1'b0;
    wait (start);
    @(negedge clk);
    gclk_rises = 0;
    gclk_falls = 0;
    for (int c = 0; c < CYCLES; c++) begin
      @(posedge clk);
      if (en || test_mode) expected++;
      #(1 + 2 * $urandom_range(900));
      en        = ($urandom_range(1) == 0);
      test_mode = ($urandom_range(19) == 0);
    end
    @(posedge clk);
    if (en || test_mode) expected++;
    @(negedge clk);
    #1;
    if (gclk_rises != expected || gclk_falls != expected) begin
      bnf_cc_result::fail(
          $sformatf(
          "%0d gated rises, %0d falls, %0d enabled cycles", gclk_rises, gclk_falls, expected));
    end
    $display("clk_gate: %0d enabled cycles of %0d", expected, CYCLES);
    bnf_cc_result::finish("clk_gate");
  end

endmodule
