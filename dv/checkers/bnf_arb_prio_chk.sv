// bnf_arb_prio_chk: bound checker of bnf_arb_prio (combinational, so deferred immediate
// assertions on every change of the inputs or outputs).
//
// Checks that gnt is one-hot or zero, is the lowest set bit of req (computed as req & -req),
// and agrees with gnt_idx.
module bnf_arb_prio_chk #(
    parameter int N = 4
) (
    input logic [        N-1:0] req,
    input logic [        N-1:0] gnt,
    input logic [$clog2(N)-1:0] gnt_idx
);

  import bnf_chk_pkg::chk_fail;

  logic [N-1:0] gnt_ref;
  logic [$clog2(N)-1:0] idx_ref;

  always_comb begin
    gnt_ref = req & (~req + N'(1));
    idx_ref = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt_ref[i]) begin
        idx_ref = $clog2(N)'(i);
      end
    end
  end

  // Deferred assertions: evaluated once the values of the time step have settled.
  always @(req or gnt or gnt_idx or gnt_ref or idx_ref) begin
    a_lowest_first :
    assert final ($onehot0(gnt) && gnt == gnt_ref)
    else chk_fail($sformatf("%m: req %b gives gnt %b, expected %b", req, gnt, gnt_ref));
    a_gnt_idx :
    assert final (gnt_idx == idx_ref)
    else chk_fail($sformatf("%m: gnt_idx %0d, expected %0d", gnt_idx, idx_ref));
  end

endmodule

bind bnf_arb_prio bnf_arb_prio_chk #(
    .N(N)
) u_bnf_arb_prio_chk (
    .req    (req),
    .gnt    (gnt),
    .gnt_idx(gnt_idx)
);
