// bnf_arb_rr: round-robin arbiter.
//
// Function: gnt is one-hot (or zero when req is zero) and grants the first requester at or after
//   the pointer, wrapping around; gnt_idx is its index. In a cycle where adv is high and some
//   request is granted, the pointer moves to one past the granted index.
// Structure: the pointer is held as a thermometer mask (ar_mask_q, ones at and above the
//   pointer). The masked requests and the plain requests each go through a find-first-one built
//   from a log2(N)-level prefix OR; the masked result wins when it is nonzero.
// Latency: gnt and gnt_idx are combinational from req and the pointer; the pointer updates on
//   the clock edge.
// Fairness: a requester that holds its request is granted before any other is granted twice,
//   that is within N grants (proved formally).
`include "bnf_assert.vh"

module bnf_arb_rr #(
    parameter integer N = 4
) (
    // clock and reset
    input  wire                 clk,
    input  wire                 rst_n,
    // requests and grant
    input  wire [        N-1:0] req,
    output wire [        N-1:0] gnt,
    output wire [$clog2(N)-1:0] gnt_idx,
    // move the pointer past the granted requester
    input  wire                 adv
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

  reg  [N-1:0] ar_mask_q;
  wire [N-1:0] ar_req_hi;
  wire [N-1:0] ar_gnt_hi;
  wire [N-1:0] ar_gnt_lo;
  wire [N-1:0] ar_gnt;
  wire         ar_any;
  wire         ar_move;
  wire [N-1:0] ar_mask_nxt;

  // Grant: first requester at or above the pointer, else the first requester overall.
  assign ar_req_hi   = req & ar_mask_q;
  assign ar_gnt_hi   = ar_req_hi & ~f_prefix_or_excl(ar_req_hi);
  assign ar_gnt_lo   = req & ~f_prefix_or_excl(req);
  assign ar_gnt      = (|ar_req_hi) ? ar_gnt_hi : ar_gnt_lo;
  assign ar_any      = |req;

  // Pointer: ones strictly above the granted index. After a grant to N-1 the mask is zero, which
  // selects the plain find-first-one, the same as a pointer of zero.
  assign ar_move     = adv && ar_any;
  assign ar_mask_nxt = f_prefix_or_excl(ar_gnt);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_mask_q <= {N{1'b1}};
    end else if (ar_move) begin
      ar_mask_q <= ar_mask_nxt;
    end
  end

  assign gnt     = ar_gnt;
  assign gnt_idx = f_encode(ar_gnt);

endmodule
