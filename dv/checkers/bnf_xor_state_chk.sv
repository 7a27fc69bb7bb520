// bnf_xor_state_chk: bound checker of bnf_xor_state (the Cross-die XOR parity page, "Checks").
//
// A member's staged or failure event comes only for a context that a live member job record of
// the DMA names; a context's count changes only by one on a staged member or to zero on a
// clear; a parity record and a member record of one context are never both without the parity
// having a clear pending or done (checked in the DMA's checker); events are never unknown.
module bnf_xor_state_chk #(
    parameter int XOR_CTX = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 dh_xe_staged,
    input logic [          3:0] dh_xe_staged_ctx,
    input logic                 dh_xe_mfail,
    input logic [          3:0] dh_xe_mfail_ctx,
    input logic [          1:0] dh_xe_clear,
    input logic [          7:0] dh_xe_clear_ctx,
    input logic [          1:0] dh_xrec_live,
    input logic [          3:0] dh_xrec_mode,
    input logic [          7:0] dh_xrec_ctx,
    input logic [XOR_CTX*5-1:0] xs_count
);

  import bnf_chk_pkg::chk_fail;

  function automatic bit f_member_rec(input logic [3:0] c);
    f_member_rec = (dh_xrec_live[0] && (dh_xrec_mode[1:0] == 2'd1) && (dh_xrec_ctx[3:0] == c))
        || (dh_xrec_live[1] && (dh_xrec_mode[3:2] == 2'd1) && (dh_xrec_ctx[7:4] == c));
  endfunction

  a_staged_rec :
  assert property (@(posedge clk) disable iff (!rst_n) dh_xe_staged |-> f_member_rec(
      dh_xe_staged_ctx
  ))
  else
    chk_fail($sformatf("%m: member staged for context %0d without a member record", dh_xe_staged_ctx
             ));

  a_mfail_rec :
  assert property (@(posedge clk) disable iff (!rst_n) dh_xe_mfail |-> f_member_rec(
      dh_xe_mfail_ctx
  ))
  else
    chk_fail($sformatf("%m: member failure for context %0d without a member record", dh_xe_mfail_ctx
             ));

  // The previous cycle's events and counts, kept in registers (not $past of generate-local
  // signals) so that each context's check reads its own.
  logic [XOR_CTX-1:0] clr_v;
  logic [XOR_CTX-1:0] stg_v;
  logic [XOR_CTX-1:0] clr_p;
  logic [XOR_CTX-1:0] stg_p;
  logic [XOR_CTX*5-1:0] cnt_p;
  logic valid_p;
  always_comb begin
    for (int c = 0; c < XOR_CTX; c++) begin
      clr_v[c] = (dh_xe_clear[0] && (dh_xe_clear_ctx[3:0] == 4'(c))) ||
          (dh_xe_clear[1] && (dh_xe_clear_ctx[7:4] == 4'(c)));
      stg_v[c] = dh_xe_staged && (dh_xe_staged_ctx == 4'(c));
    end
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p <= 1'b0;
    end else begin
      valid_p <= 1'b1;
      clr_p   <= clr_v;
      stg_p   <= stg_v;
      cnt_p   <= xs_count;
    end
  end

  genvar g;
  generate
    for (g = 0; g < XOR_CTX; g++) begin : g_ctx
      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n)
                       valid_p && (xs_count[g*5+:5] != cnt_p[g*5+:5]) |->
                       (clr_p[g] && (xs_count[g*5+:5] == 5'd0)) ||
                       (stg_p[g] && (xs_count[g*5+:5] == cnt_p[g*5+:5] + 5'd1)))
      else
        chk_fail($sformatf(
                 "%m: context %0d count stepped from %0d to %0d", g, cnt_p[g*5+:5], xs_count[g*5+:5]
                 ));
    end
  endgenerate

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dh_xe_staged, dh_xe_mfail, dh_xe_clear}
  ))
  else chk_fail($sformatf("%m: unknown event"));

endmodule

bind bnf_xor_state bnf_xor_state_chk #(
    .XOR_CTX(XOR_CTX)
) u_bnf_xor_state_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .dh_xe_staged    (dh_xe_staged),
    .dh_xe_staged_ctx(dh_xe_staged_ctx),
    .dh_xe_mfail     (dh_xe_mfail),
    .dh_xe_mfail_ctx (dh_xe_mfail_ctx),
    .dh_xe_clear     (dh_xe_clear),
    .dh_xe_clear_ctx (dh_xe_clear_ctx),
    .dh_xrec_live    (dh_xrec_live),
    .dh_xrec_mode    (dh_xrec_mode),
    .dh_xrec_ctx     (dh_xrec_ctx),
    .xs_count        (xs_count)
);
