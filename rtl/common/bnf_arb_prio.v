// bnf_arb_prio: fixed-priority arbiter, lowest index first.
//
// Function: gnt has one bit set, at the lowest set bit of req, or is zero when req is zero;
//   gnt_idx is the index of that bit (zero when req is zero).
// Structure: find-first-one from a log2(N)-level prefix OR, then an OR-tree encoder.
// Latency: combinational.
`include "bnf_assert.vh"

module bnf_arb_prio #(
    parameter integer N = 4
) (
    // requests and grant
    input  wire [        N-1:0] req,
    output wire [        N-1:0] gnt,
    output wire [$clog2(N)-1:0] gnt_idx
);

  localparam integer IW = $clog2(N);

  `BNF_ELAB_CHECK(g_chk_n, N >= 2)

  // Bit i of the result is the OR of bits 0 .. i-1 of x (exclusive prefix OR), log2(N) levels.
  function [N-1:0] f_prefix_or_excl(input [N-1:0] x);
    integer s;
    reg [N-1:0] p;
    begin
      p = x << 1;
      for (s = 1; s < N; s = s * 2) begin
        p = p | (p << s);
      end
      f_prefix_or_excl = p;
    end
  endfunction

  // One-hot to index: bit b of the index is the OR of the grant bits whose index has bit b set.
  function [IW-1:0] f_encode(input [N-1:0] onehot);
    integer i;
    integer b;
    reg [IW-1:0] idx;
    begin
      idx = {IW{1'b0}};
      for (b = 0; b < IW; b = b + 1) begin
        for (i = 0; i < N; i = i + 1) begin
          if (((i >> b) & 1) == 1) begin
            idx[b] = idx[b] | onehot[i];
          end
        end
      end
      f_encode = idx;
    end
  endfunction

  wire [N-1:0] ap_gnt;

  assign ap_gnt  = req & ~f_prefix_or_excl(req);
  assign gnt     = ap_gnt;
  assign gnt_idx = f_encode(ap_gnt);

endmodule
