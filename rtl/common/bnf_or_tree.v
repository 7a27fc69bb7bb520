// bnf_or_tree: pipelined OR reduction.
//
// Function: dout = |din, out_valid marks it. Each level ORs groups of FANIN inputs and registers
//   the results; levels repeat until one bit is left.
// Latency: LAT = max(1, ceil(log_FANIN(W))) cycles from in_valid to out_valid (exported
//   localparam); one input per cycle.
// Timing: one level is a FANIN-input OR (four 2-input levels at FANIN = 16).
// Registers: the valid pipeline is reset; the OR results are datapath registers enabled by the
//   valid of their stage.
`include "bnf_assert.vh"

module bnf_or_tree #(
    parameter integer W     = 64,
    parameter integer FANIN = 16
) (
    // clock and reset
    input  wire         clk,
    input  wire         rst_n,
    // input
    input  wire         in_valid,
    input  wire [W-1:0] din,
    // result
    output wire         out_valid,
    output wire         dout
);

  // Number of levels until one output is left.
  function integer f_levels(input integer dummy);
    integer n;
    integer lv;
    begin
      n  = W;
      lv = 0;
      while (n > 1 || lv == 0) begin
        n  = (n + FANIN - 1) / FANIN;
        lv = lv + 1;
      end
      f_levels = lv + 0 * dummy;
    end
  endfunction

  // Outputs of level l (level 0 reads din).
  function integer f_outs(input integer l);
    integer n;
    integer t;
    begin
      n = W;
      for (t = 0; t <= l; t = t + 1) begin
        n = (n + FANIN - 1) / FANIN;
      end
      f_outs = n;
    end
  endfunction

  localparam integer LAT = f_levels(0);

  `BNF_ELAB_CHECK(g_chk_w, W >= 1)
  `BNF_ELAB_CHECK(g_chk_fanin, FANIN >= 2)

  // Inputs of level l are ot_node[l*W +: W]; level 0 inputs are din; output of the last level
  // is ot_node[LAT*W].
  wire [(LAT+1)*W-1:0] ot_node;
  reg  [      LAT-1:0] ot_vld_q;
  wire [      LAT-1:0] ot_vld_nxt;

  generate
    if (LAT > 1) begin : g_vld_shift
      assign ot_vld_nxt = {ot_vld_q[LAT-2:0], in_valid};
    end else begin : g_vld_one
      assign ot_vld_nxt = in_valid;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ot_vld_q <= {LAT{1'b0}};
    end else begin
      ot_vld_q <= ot_vld_nxt;
    end
  end

  assign ot_node[W-1:0] = din;

  genvar l;
  genvar i;
  generate
    for (l = 0; l < LAT; l = l + 1) begin : g_level
      wire ot_level_en;
      if (l == 0) begin : g_en_in
        assign ot_level_en = in_valid;
      end else begin : g_en_vld
        assign ot_level_en = ot_vld_q[l-1];
      end
      for (i = 0; i < f_outs(l); i = i + 1) begin : g_node
        localparam integer LO = i * FANIN;
        localparam integer N_IN = (l == 0) ? W : f_outs(l - 1);
        localparam integer HI = ((i + 1) * FANIN < N_IN) ? (i + 1) * FANIN : N_IN;
        reg ot_or_q;
        always @(posedge clk) begin
          if (ot_level_en) begin
            ot_or_q <= |ot_node[l*W+LO+:HI-LO];
          end
        end
        assign ot_node[(l+1)*W+i] = ot_or_q;
      end
      if (f_outs(l) < W) begin : g_unused
        assign ot_node[(l+1)*W+f_outs(l)+:W-f_outs(l)] = {(W - f_outs(l)) {1'b0}};
      end
    end
  endgenerate

  assign out_valid = ot_vld_q[LAT-1];
  assign dout      = ot_node[LAT*W];

endmodule
