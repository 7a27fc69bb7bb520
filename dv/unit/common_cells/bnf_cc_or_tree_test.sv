// bnf_cc_or_tree_test: bnf_or_tree against a reduction OR, with random in_valid and inputs that
// are mostly zero (a single one at a random position, or none). out_valid must come exactly
// LAT = max(1, ceil(log_FANIN(W))) cycles after in_valid.
module bnf_cc_or_tree_test #(
    parameter int W     = 100,
    parameter int FANIN = 4
) (
    input logic clk,
    input logic start
);

  localparam int CYCLES = 3000;

  logic         rst_n;
  logic         in_valid;
  logic [W-1:0] din;
  logic         out_valid;
  logic         dout;

  bnf_or_tree #(
      .W    (W),
      .FANIN(FANIN)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .din      (din),
      .out_valid(out_valid),
      .dout     (dout)
  );

  initial begin
    static int lat = 1;
    static longint reach = FANIN;
    int exp_valid[$];
    int exp_or[$];
    static int ones = 0;
    static int zeros = 0;
    while (reach < W) begin
      reach *= FANIN;
      lat++;
    end
    rst_n    = 1'b1;
    in_valid = 1'b0;
    din      = '0;
    wait (start);
    if (u_dut.LAT != lat) begin
      bnf_cc_result::fail($sformatf("LAT %0d, expected %0d", u_dut.LAT, lat));
    end
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < CYCLES + lat; c++) begin
      in_valid = (c < CYCLES) && ($urandom_range(9) < 7);
      din = '0;
      if ($urandom_range(1) == 0) din[$urandom_range(W-1)] = 1'b1;
      exp_valid.push_back(in_valid);
      exp_or.push_back(|din);
      @(negedge clk);
      if (exp_valid.size() == lat) begin
        automatic int v = exp_valid.pop_front();
        automatic int o = exp_or.pop_front();
        if (out_valid != v || (v && dout != o)) begin
          bnf_cc_result::fail(
              $sformatf(
              "cycle %0d: out_valid %0b dout %0b, expected %0b %0b", c, out_valid, dout, v, o));
        end
        if (v && o) ones++;
        if (v && !o) zeros++;
      end
    end
    $display("or_tree_w%0d_f%0d: LAT %0d, %0d ones and %0d zeros checked", W, FANIN, lat, ones,
             zeros);
    bnf_cc_result::finish($sformatf("or_tree_w%0d_f%0d", W, FANIN));
  end

endmodule
