// bnf_qm_wrr_chk: bound checker of bnf_qm_wrr: the grant is one-hot or zero, inside the
// requests, and present whenever some ring requests.
module bnf_qm_wrr_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] gnt
);

  import bnf_chk_pkg::chk_fail;

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt))
  else chk_fail($sformatf("%m: grant %b not one-hot", gnt));

  a_in_req :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0)
  else chk_fail($sformatf("%m: grant %b outside requests %b", gnt, req));

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) == (gnt != '0))
  else chk_fail($sformatf("%m: requests %b but grant %b", req, gnt));

endmodule

bind bnf_qm_wrr bnf_qm_wrr_chk #(
    .N(N)
) u_bnf_qm_wrr_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .gnt  (gnt)
);
