// bnf_or_tree_chk: bound checker of bnf_or_tree.
//
// Checks that LAT equals max(1, ceil(log_FANIN(W))), that out_valid follows in_valid by LAT
// cycles, that dout is the OR of the din of LAT cycles earlier, and known outputs after reset.
module bnf_or_tree_chk #(
    parameter int W     = 64,
    parameter int FANIN = 16,
    parameter int LAT   = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic [W-1:0] din,
    input logic         out_valid,
    input logic         dout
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
    longint unsigned reach;
    int levels;
    reach  = longint'(FANIN);
    levels = 1;
    while (reach < longint'(W)) begin
      reach  = reach * longint'(FANIN);
      levels = levels + 1;
    end
    if (LAT != levels) begin
      chk_fail($sformatf("%m: LAT %0d, expected %0d levels", LAT, levels));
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

  a_dout :
  assert property (@(posedge clk) disable iff (chk_off)
      cycles_since_reset >= LAT && out_valid |-> dout == (|$past(
      din, LAT
  )))
  else chk_fail($sformatf("%m: dout %0b differs from the OR of the input", dout));

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(out_valid))
  else chk_fail($sformatf("%m: unknown out_valid"));

endmodule

bind bnf_or_tree bnf_or_tree_chk #(
    .W    (W),
    .FANIN(FANIN),
    .LAT  (LAT)
) u_bnf_or_tree_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .din      (din),
    .out_valid(out_valid),
    .dout     (dout)
);
