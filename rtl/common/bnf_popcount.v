// bnf_popcount: pipelined population count.
//
// Function: count is the number of ones in din, out_valid marks it. The first stage sums groups
//   of LEAF bits (the last group also takes the W mod LEAF remaining bits, so there are
//   max(1, W/LEAF) groups); then a binary tree of adders, one register level per tree level.
// Latency: LAT = $clog2(W/LEAF) + 1 cycles from in_valid to out_valid (exported localparam);
//   one input per cycle.
// Timing: one stage holds a popcount of fewer than 2*LEAF bits or one adder of $clog2(W+1)
//   bits.
// Registers: the valid pipeline is reset; the sums are datapath registers enabled by the valid
//   of their stage.
`include "bnf_assert.vh"

module bnf_popcount #(
    parameter integer W    = 64,
    parameter integer LEAF = 8
) (
    // clock and reset
    input  wire                   clk,
    input  wire                   rst_n,
    // input
    input  wire                   in_valid,
    input  wire [          W-1:0] din,
    // result
    output wire                   out_valid,
    output wire [$clog2(W+1)-1:0] count
);

  localparam integer NG = (W < LEAF) ? 1 : W / LEAF;
  localparam integer LVL = $clog2(NG);
  localparam integer LAT = LVL + 1;
  localparam integer CW = $clog2(W + 1);
  localparam [CW-1:0] CNT_ONE = 1;

  `BNF_ELAB_CHECK(g_chk_w, W >= 1)
  `BNF_ELAB_CHECK(g_chk_leaf, LEAF >= 1)

  // Nodes at tree level l: NG halved l times, rounded up.
  function integer f_nodes(input integer l);
    integer n;
    integer t;
    begin
      n = NG;
      for (t = 0; t < l; t = t + 1) begin
        n = (n + 1) / 2;
      end
      f_nodes = n;
    end
  endfunction

  // First bit of group g; the last group ends at W.
  function integer f_leaf_lo(input integer g);
    f_leaf_lo = g * LEAF;
  endfunction

  function integer f_leaf_hi(input integer g);
    f_leaf_hi = (g == NG - 1) ? W : (g + 1) * LEAF;
  endfunction

  // Node i of level l is pc_node[l*NG + i].
  wire [CW-1:0] pc_node[0:LAT*NG-1];
  reg [LAT-1:0] pc_vld_q;
  wire [LAT-1:0] pc_vld_nxt;

  // Valid pipeline: bit l is the valid of level l.
  generate
    if (LAT > 1) begin : g_vld_shift
      assign pc_vld_nxt = {pc_vld_q[LAT-2:0], in_valid};
    end else begin : g_vld_one
      assign pc_vld_nxt = in_valid;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_vld_q <= {LAT{1'b0}};
    end else begin
      pc_vld_q <= pc_vld_nxt;
    end
  end

  genvar g;
  genvar l;
  genvar i;
  generate
    // Level 0: group sums.
    for (g = 0; g < NG; g = g + 1) begin : g_leaf
      reg [CW-1:0] pc_leaf_sum;
      reg [CW-1:0] pc_leaf_q;
      integer b;
      always @* begin
        pc_leaf_sum = {CW{1'b0}};
        for (b = f_leaf_lo(g); b < f_leaf_hi(g); b = b + 1) begin
          if (din[b]) begin
            pc_leaf_sum = pc_leaf_sum + CNT_ONE;
          end
        end
      end
      always @(posedge clk) begin
        if (in_valid) begin
          pc_leaf_q <= pc_leaf_sum;
        end
      end
      assign pc_node[g] = pc_leaf_q;
    end

    // Levels 1 .. LVL: pairwise sums; an odd last node passes through its own register.
    for (l = 1; l < LAT; l = l + 1) begin : g_level
      for (i = 0; i < f_nodes(l); i = i + 1) begin : g_node
        reg  [CW-1:0] pc_sum_q;
        wire [CW-1:0] pc_sum;
        if (2 * i + 1 < f_nodes(l - 1)) begin : g_pair
          assign pc_sum = pc_node[(l-1)*NG+2*i] + pc_node[(l-1)*NG+2*i+1];
        end else begin : g_single
          assign pc_sum = pc_node[(l-1)*NG+2*i];
        end
        always @(posedge clk) begin
          if (pc_vld_q[l-1]) begin
            pc_sum_q <= pc_sum;
          end
        end
        assign pc_node[l*NG+i] = pc_sum_q;
      end
      // Unused slots of the node array.
      for (i = f_nodes(l); i < NG; i = i + 1) begin : g_unused
        assign pc_node[l*NG+i] = {CW{1'b0}};
      end
    end
  endgenerate

  assign out_valid = pc_vld_q[LAT-1];
  assign count     = pc_node[(LAT-1)*NG];

endmodule
