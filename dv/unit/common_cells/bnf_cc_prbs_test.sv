// bnf_cc_prbs_test: bnf_prbs against the bit-serial model of the sequence definition.
//
// After reset (state 1) and then over random cycles of load (random seeds, some zero) and en,
// out must equal the model's next W bits in every cycle.
module bnf_cc_prbs_test #(
    parameter int W = 16
) (
    input logic clk,
    input logic start
);

  localparam int CYCLES = 4000;

  logic                     rst_n;
  logic                     load;
  logic             [ 22:0] seed;
  logic                     en;
  logic             [W-1:0] out;
  bnf_cc_prbs_model         model;

  bnf_prbs #(
      .W(W)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .load (load),
      .seed (seed),
      .en   (en),
      .out  (out)
  );

  initial begin
    bit [255:0] exp;
    static int loads = 0;
    rst_n = 1'b1;
    load  = 1'b0;
    seed  = '0;
    en    = 1'b0;
    model = new();
    wait (start);
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < CYCLES; c++) begin
      exp = model.peek(W);
      if (out !== exp[W-1:0]) begin
        bnf_cc_result::fail($sformatf("cycle %0d: out %h, model %h", c, out, exp[W-1:0]));
      end
      load = ($urandom_range(19) == 0);
      en   = ($urandom_range(9) < 7);
      seed = ($urandom_range(9) == 0) ? 23'h0 : 23'($urandom());
      @(negedge clk);
      if (load) begin
        model.load(seed);
        loads++;
      end else if (en) begin
        model.advance(W);
      end
    end
    $display("prbs_w%0d: %0d cycles, %0d loads", W, CYCLES, loads);
    bnf_cc_result::finish($sformatf("prbs_w%0d", W));
  end

endmodule
