// bnf_cc_arb_prio_test: bnf_arb_prio against a loop reference (lowest index first), over every
// request pattern for N <= 8 and random patterns above.
module bnf_cc_arb_prio_test #(
    parameter int N = 7
) (
    input logic clk,
    input logic start
);

  logic [        N-1:0] req;
  logic [        N-1:0] gnt;
  logic [$clog2(N)-1:0] gnt_idx;

  bnf_arb_prio #(
      .N(N)
  ) u_dut (
      .req    (req),
      .gnt    (gnt),
      .gnt_idx(gnt_idx)
  );

  initial begin
    static int patterns = (N <= 8) ? (1 << N) : 4000;
    req = '0;
    wait (start);
    for (int p = 0; p < patterns; p++) begin
      automatic logic [N-1:0] exp = '0;
      automatic int g = -1;
      req = (N <= 8) ? N'(p) : N'({$urandom(), $urandom()});
      @(negedge clk);
      for (int i = N - 1; i >= 0; i--) begin
        if (req[i]) g = i;
      end
      if (g >= 0) exp[g] = 1'b1;
      if (gnt !== exp || int'(gnt_idx) != ((g < 0) ? 0 : g)) begin
        bnf_cc_result::fail($sformatf("req %b: gnt %b idx %0d, expected %b", req, gnt, gnt_idx, exp
                            ));
      end
    end
    $display("arb_prio_n%0d: %0d request patterns", N, patterns);
    bnf_cc_result::finish($sformatf("arb_prio_n%0d", N));
  end

endmodule
