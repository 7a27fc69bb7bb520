// bnf_popcount_chk: bound checker of bnf_popcount.
//
// Checks that LAT equals $clog2(W/LEAF) + 1, that out_valid follows in_valid by LAT cycles, that
// count is the number of ones of the din of LAT cycles earlier, and known outputs after reset.
module bnf_popcount_chk #(
    parameter int W    = 64,
    parameter int LEAF = 8,
    parameter int LAT  = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic [          W-1:0] din,
    input logic                   out_valid,
    input logic [$clog2(W+1)-1:0] count
);

  import bnf_chk_pkg::chk_fail;

  // Checking starts at the first reset: before it the state is random.
  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  int unsigned cycles_since_reset;

  initial begin
    if (LAT != $clog2(W / LEAF) + 1) begin
      chk_fail($sformatf("%m: LAT %0d, the interface gives %0d", LAT, $clog2(W / LEAF) + 1));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < LAT) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  a_valid_delay :
  assert property (@(posedge clk) disable iff (chk_off)
      cycles_since_reset >= LAT |-> out_valid == $past(
      in_valid, LAT
  ))
  else chk_fail($sformatf("%m: out_valid is not in_valid delayed by %0d", LAT));

  a_valid_after_reset :
  assert property (@(posedge clk) disable iff (chk_off) cycles_since_reset < LAT |-> !out_valid)
  else chk_fail($sformatf("%m: out_valid before the pipeline filled after reset"));

  a_count :
  assert property (@(posedge clk) disable iff (chk_off)
      cycles_since_reset >= LAT && out_valid |-> count == $countones(
      $past(din, LAT)
  ))
  else chk_fail($sformatf("%m: count %0d, expected %0d", count, $countones($past(din, LAT))));

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(out_valid))
  else chk_fail($sformatf("%m: unknown out_valid"));

endmodule

bind bnf_popcount bnf_popcount_chk #(
    .W   (W),
    .LEAF(LEAF),
    .LAT (LAT)
) u_bnf_popcount_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .din      (din),
    .out_valid(out_valid),
    .count    (count)
);
