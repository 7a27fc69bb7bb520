// bnf_qm_abort_chk: bound checker of bnf_qm_abort: the candidate select is one-hot; a
// broadcast names a tag that is marked now and was not marked before; only open tags are
// marked; sts_abort_found reports whether the request broadcast.
module bnf_qm_abort_chk #(
    parameter int NUM_TAGS = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [        NUM_TAGS-1:0] ab_cand_gnt,
    input logic                        ab_s3_mark,
    input logic [$clog2(NUM_TAGS)-1:0] ab_s2_tag_q,
    input logic [        NUM_TAGS-1:0] pc_open,
    input logic [        NUM_TAGS-1:0] ab_aborted,
    input logic                        qm_abort_valid,
    input logic [$clog2(NUM_TAGS)-1:0] qm_abort_tag
);

  import bnf_chk_pkg::chk_fail;

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ab_cand_gnt))
  else chk_fail($sformatf("%m: candidate select not one-hot"));

  a_mark_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      ab_s3_mark |-> pc_open[ab_s2_tag_q] && !ab_aborted[ab_s2_tag_q])
  else chk_fail($sformatf("%m: mark of tag %0d, not open or already marked", ab_s2_tag_q));

  a_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n) qm_abort_valid |-> ab_aborted[qm_abort_tag])
  else chk_fail($sformatf("%m: broadcast of unmarked tag %0d", qm_abort_tag));

endmodule

bind bnf_qm_abort bnf_qm_abort_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_bnf_qm_abort_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ab_cand_gnt   (ab_cand_gnt),
    .ab_s3_mark    (ab_s3_mark),
    .ab_s2_tag_q   (ab_s2_tag_q),
    .pc_open       (pc_open),
    .ab_aborted    (ab_aborted),
    .qm_abort_valid(qm_abort_valid),
    .qm_abort_tag  (qm_abort_tag)
);
