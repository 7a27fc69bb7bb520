// bnf_phy_rpath_chk: bound checker of bnf_phy_rpath (read FIFO to slot or sequencer).
//
// Checks that every data word taken has a read job, that a SYNC marker is taken only when no
// slot write, codeword report or partly received codeword is pending (so the SYNC follows every
// codeword before it), that at most one read-FIFO entry is taken per cycle and no more words
// per job than the job has, and the codeword report FIFO never overflows.
module bnf_phy_rpath_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rf_valid,
    input logic        rf_ready,
    input logic        rf_marker,
    input logic        rj_valid,
    input logic [15:0] rp_cnt_q,
    input logic [15:0] rj_nwords,
    input logic        rp_take_st,
    input logic        rp_take_slot,
    input logic        rp_take_marker,
    input logic        wr_vld_q,
    input logic [ 1:0] cwq_count,
    input logic        cwq_push,
    input logic        cwq_wr_ready,
    input logic        rp_act_q
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_word_has_job :
  assert property (@(posedge clk) disable iff (chk_off)
      rf_valid && rf_ready && !rf_marker |-> rj_valid)
  else chk_fail($sformatf("%m: data-out word without a read job"));

  a_marker_quiet :
  assert property (@(posedge clk) disable iff (chk_off)
      rp_take_marker |-> !wr_vld_q && cwq_count == 2'd0 && !rp_act_q)
  else chk_fail($sformatf("%m: SYNC taken with a codeword still pending"));

  a_one_take :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      {rp_take_st, rp_take_slot, rp_take_marker}
  ))
  else chk_fail($sformatf("%m: more than one read-FIFO entry taken in a cycle"));

  a_job_bound :
  assert property (@(posedge clk) disable iff (chk_off)
      (rp_take_st || rp_take_slot) |-> rp_cnt_q < rj_nwords)
  else chk_fail($sformatf("%m: more words than the read job has"));

  a_cwq_room :
  assert property (@(posedge clk) disable iff (chk_off) cwq_push |-> cwq_wr_ready)
  else chk_fail($sformatf("%m: codeword report pushed into a full FIFO"));

endmodule

bind bnf_phy_rpath bnf_phy_rpath_chk u_bnf_phy_rpath_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rf_valid      (rf_valid),
    .rf_ready      (rf_ready),
    .rf_marker     (rf_marker),
    .rj_valid      (rj_valid),
    .rp_cnt_q      (rp_cnt_q),
    .rj_nwords     (rj_nwords),
    .rp_take_st    (rp_take_st),
    .rp_take_slot  (rp_take_slot),
    .rp_take_marker(rp_take_marker),
    .wr_vld_q      (wr_vld_q),
    .cwq_count     (cwq_count),
    .cwq_push      (cwq_push),
    .cwq_wr_ready  (cwq_wr_ready),
    .rp_act_q      (rp_act_q)
);
