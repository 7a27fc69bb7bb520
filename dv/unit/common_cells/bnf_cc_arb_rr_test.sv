// bnf_cc_arb_rr_test: bnf_arb_rr against a reference round robin with an index pointer.
//
// Requesters raise requests at random and hold them until granted with adv; adv is sometimes
// low. Every cycle gnt and gnt_idx must equal the reference (first requester at or after the
// pointer; the pointer moves to one past the grant on adv), and no requester may wait through
// N grants to others.
module bnf_cc_arb_rr_test #(
    parameter int N = 5
) (
    input logic clk,
    input logic start
);

  localparam int CYCLES = 6000;

  logic                 rst_n;
  logic [        N-1:0] req;
  logic [        N-1:0] gnt;
  logic [$clog2(N)-1:0] gnt_idx;
  logic                 adv;

  bnf_arb_rr #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .gnt    (gnt),
      .gnt_idx(gnt_idx),
      .adv    (adv)
  );

  initial begin
    static int ptr = 0;
    int waited[N];
    static int max_wait = 0;
    static int grants = 0;
    rst_n = 1'b1;
    req   = '0;
    adv   = 1'b0;
    for (int i = 0; i < N; i++) waited[i] = 0;
    wait (start);
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < CYCLES; c++) begin
      automatic logic [N-1:0] exp = '0;
      automatic int g = -1;
      // New requests; a pending request stays until granted.
      for (int i = 0; i < N; i++) begin
        if (!req[i] && $urandom_range(99) < ((c / 1000) % 2 == 0 ? 60 : 15)) begin
          req[i] = 1'b1;
        end
      end
      adv = ($urandom_range(9) < 8);
      #1;
      for (int k = 0; k < N; k++) begin
        if (g < 0 && req[(ptr+k)%N]) begin
          g = (ptr + k) % N;
        end
      end
      if (g >= 0) exp[g] = 1'b1;
      if (gnt !== exp || (g >= 0 && int'(gnt_idx) != g)) begin
        bnf_cc_result::fail(
            $sformatf("req %b pointer %0d: gnt %b idx %0d, expected %b", req, ptr, gnt, gnt_idx, exp
            ));
      end
      @(negedge clk);
      if (adv && g >= 0) begin
        grants++;
        for (int i = 0; i < N; i++) begin
          if (i != g && req[i]) begin
            waited[i]++;
            if (waited[i] > max_wait) max_wait = waited[i];
          end
        end
        waited[g] = 0;
        req[g] = 1'b0;
        ptr = (g + 1) % N;
      end
    end
    if (max_wait >= N) begin
      bnf_cc_result::fail($sformatf("a requester waited through %0d grants", max_wait));
    end
    $display("arb_rr_n%0d: %0d grants, longest wait %0d grants to others", N, grants, max_wait);
    bnf_cc_result::finish($sformatf("arb_rr_n%0d", N));
  end

endmodule
