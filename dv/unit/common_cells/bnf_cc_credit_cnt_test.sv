// bnf_cc_credit_cnt_test: bnf_credit_cnt against a reference count, with random legal take and
// give (never take at zero alone, never give at MAX alone); count and avail are checked every
// cycle and both bounds must be reached.
module bnf_cc_credit_cnt_test #(
    parameter int MAX  = 5,
    parameter int INIT = 3
) (
    input logic clk,
    input logic start
);

  localparam int CYCLES = 4000;

  logic                     rst_n;
  logic                     take;
  logic                     give;
  logic [$clog2(MAX+1)-1:0] count;
  logic                     avail;

  bnf_credit_cnt #(
      .MAX (MAX),
      .INIT(INIT)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .take (take),
      .give (give),
      .count(count),
      .avail(avail)
  );

  initial begin
    static int model = INIT;
    static int at_zero = 0;
    static int at_max = 0;
    rst_n = 1'b1;
    take  = 1'b0;
    give  = 1'b0;
    wait (start);
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < CYCLES; c++) begin
      automatic int bias = ((c / 300) % 2 == 0) ? 70 : 30;
      if (int'(count) != model || avail != (model != 0)) begin
        bnf_cc_result::fail($sformatf("count %0d avail %0b, expected %0d", count, avail, model));
      end
      if (model == 0) at_zero++;
      if (model == MAX) at_max++;
      take = ($urandom_range(99) < bias);
      give = ($urandom_range(99) < 100 - bias);
      if (take && !give && model == 0) take = 1'b0;
      if (give && !take && model == MAX) give = 1'b0;
      @(negedge clk);
      model = model - int'(take) + int'(give);
    end
    if (at_zero == 0 || at_max == 0) begin
      bnf_cc_result::fail("count never reached both 0 and MAX");
    end
    $display("credit_cnt_m%0d: %0d cycles at 0, %0d at MAX", MAX, at_zero, at_max);
    bnf_cc_result::finish($sformatf("credit_cnt_m%0d", MAX));
  end

endmodule
