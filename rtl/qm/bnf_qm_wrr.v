// bnf_qm_wrr: weighted round robin over the four submission rings, lowest ring first.
//
// Function: an arbitration round gives ring r up to weight[r] units (a weight of 0 counts as
//   1). A requesting ring with credit left is granted, the lowest index first, so host reads
//   (ring 0) go first within a round. When no requesting ring has credit left the round ends:
//   every credit is refilled in the same cycle and the grant goes to the lowest requesting ring.
//   take (the grant was used) subtracts take_n from the granted ring's credit, saturating at 0.
// Latency: gnt and gnt_idx are combinational from req and the credits; credits update on the
//   clock edge after take.
`include "bnf_assert.vh"

module bnf_qm_wrr #(
    parameter integer N = 4
) (
    // clock and reset
    input  wire                 clk,
    input  wire                 rst_n,
    // requests and weights (ring r in [r*8 +: 8])
    input  wire [        N-1:0] req,
    input  wire [      N*8-1:0] weight,
    // grant
    output wire [        N-1:0] gnt,
    output wire [$clog2(N)-1:0] gnt_idx,
    // the grant was used, for take_n units
    input  wire                 take,
    input  wire [          7:0] take_n
);

  `BNF_ELAB_CHECK(g_chk_n, N >= 2)

  reg  [N*8-1:0] wr_cred_q;
  reg  [N*8-1:0] wr_cred_nxt;
  wire [  N-1:0] wr_has_cred;
  wire [  N-1:0] wr_elig;
  wire           wr_refill;
  wire [  N-1:0] wr_pick;


  // Effective weight: 0 counts as 1, so a ring is never shut out.
  function automatic [7:0] f_weight(input [7:0] w);
    begin
      f_weight = (w == 8'd0) ? 8'd1 : w;
    end
  endfunction

  // Saturating subtraction.
  function automatic [7:0] f_sub_sat(input [7:0] a, input [7:0] b);
    begin
      f_sub_sat = (a > b) ? a - b : 8'd0;
    end
  endfunction

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_cred
      assign wr_has_cred[g] = (wr_cred_q[g*8+:8] != 8'd0);
    end
  endgenerate

  assign wr_elig   = req & wr_has_cred;
  assign wr_refill = (wr_elig == {N{1'b0}});
  assign wr_pick   = wr_refill ? req : wr_elig;

  bnf_arb_prio #(
      .N(N)
  ) u_prio (
      .req    (wr_pick),
      .gnt    (gnt),
      .gnt_idx(gnt_idx)
  );

  // Credits: a round ends when no requester has credit; the refill and the grant's charge
  // happen in the same cycle.
  always @* begin : p_loop1
    integer i;
    wr_cred_nxt = wr_cred_q;
    if (take) begin
      for (i = 0; i < N; i = i + 1) begin
        if (wr_refill) begin
          wr_cred_nxt[i*8+:8] = gnt[i] ? f_sub_sat(f_weight(weight[i*8+:8]), take_n) :
              f_weight(weight[i*8+:8]);
        end else if (gnt[i]) begin
          wr_cred_nxt[i*8+:8] = f_sub_sat(wr_cred_q[i*8+:8], take_n);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_cred_q <= {(N * 8) {1'b0}};
    end else begin
      wr_cred_q <= wr_cred_nxt;
    end
  end

endmodule
