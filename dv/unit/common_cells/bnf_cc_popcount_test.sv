// bnf_cc_popcount_test: bnf_popcount against $countones, with random in_valid. out_valid must
// come exactly LAT = $clog2(W/LEAF) + 1 cycles after in_valid with the count of that input;
// dense, sparse, all-zero and all-one inputs.
module bnf_cc_popcount_test #(
    parameter int W    = 100,
    parameter int LEAF = 8
) (
    input logic clk,
    input logic start
);

  localparam int LAT = $clog2(W / LEAF) + 1;
  localparam int CYCLES = 3000;

  logic                   rst_n;
  logic                   in_valid;
  logic [          W-1:0] din;
  logic                   out_valid;
  logic [$clog2(W+1)-1:0] count;

  bnf_popcount #(
      .W   (W),
      .LEAF(LEAF)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .din      (din),
      .out_valid(out_valid),
      .count    (count)
  );

  initial begin
    int exp_valid[$];
    int exp_count[$];
    static int checked = 0;
    rst_n    = 1'b1;
    in_valid = 1'b0;
    din      = '0;
    wait (start);
    if (u_dut.LAT != LAT) begin
      bnf_cc_result::fail($sformatf("LAT %0d, the interface gives %0d", u_dut.LAT, LAT));
    end
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < CYCLES + LAT; c++) begin
      automatic int mode = $urandom_range(3);
      in_valid = (c < CYCLES) && ($urandom_range(9) < 7);
      for (int i = 0; i < W; i++) begin
        case (mode)
          0: din[i] = 1'($urandom());
          1: din[i] = ($urandom_range(19) == 0);
          2: din[i] = (c % 2 == 0) ? 1'b0 : 1'b1;
          default: din[i] = ($urandom_range(19) != 0);
        endcase
      end
      exp_valid.push_back(in_valid);
      exp_count.push_back($countones(din));
      @(negedge clk);
      if (exp_valid.size() == LAT) begin
        automatic int v = exp_valid.pop_front();
        automatic int n = exp_count.pop_front();
        if (out_valid != v) begin
          bnf_cc_result::fail($sformatf("cycle %0d: out_valid %0b, expected %0b", c, out_valid, v));
        end else if (v && int'(count) != n) begin
          bnf_cc_result::fail($sformatf("cycle %0d: count %0d, expected %0d", c, count, n));
        end
        if (v) checked++;
      end
    end
    $display("popcount_w%0d: LAT %0d, %0d counts checked", W, LAT, checked);
    bnf_cc_result::finish($sformatf("popcount_w%0d", W));
  end

endmodule
