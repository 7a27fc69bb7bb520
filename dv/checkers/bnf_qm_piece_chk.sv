// bnf_qm_piece_chk: bound checker of bnf_qm_piece.
//
// The event arbiter's grant is one-hot and always takes an allocation; the reporting units
// hold their reports until ready and report only open tags; an allocation never hits an open
// tag; the completion queue is never written while full; a tag completes at most once per
// allocation; an array result that is not OK (on which a read completes at once) never follows
// a codeword report of the same command.
module bnf_qm_piece_chk #(
    parameter int NUM_TAGS = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        tw_valid,
    input logic [$clog2(NUM_TAGS)-1:0] tw_tag,
    input logic                        sd_done_valid,
    input logic                        sd_done_ready,
    input logic [$clog2(NUM_TAGS)-1:0] sd_done_tag,
    input logic [                 7:0] sd_done_status,
    input logic                        rc_cw_valid,
    input logic                        rc_cw_ready,
    input logic [$clog2(NUM_TAGS)-1:0] rc_cw_tag,
    input logic [                 2:0] rc_cw_cw,
    input logic [                 3:0] p0_gnt,
    input logic [        NUM_TAGS-1:0] pc_open,
    input logic                        pc_done_valid,
    input logic [$clog2(NUM_TAGS)-1:0] pc_done_tag,
    input logic                        cq_wr_ready
);

  import bnf_chk_pkg::chk_fail;

  bit          allocated[NUM_TAGS];
  int unsigned cw_seen  [NUM_TAGS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (allocated[i]) allocated[i] = 1'b0;
      foreach (cw_seen[i]) cw_seen[i] = 0;
    end else begin
      if (pc_done_valid) begin
        if (!allocated[pc_done_tag])
          chk_fail($sformatf("%m: tag %0d completed twice", pc_done_tag));
        allocated[pc_done_tag] = 1'b0;
      end
      if (sd_done_valid && sd_done_ready && sd_done_status != 8'h00 &&
          cw_seen[sd_done_tag] != 0) begin
        chk_fail($sformatf(
                 "%m: array result %h for tag %0d after %0d codeword reports",
                 sd_done_status,
                 sd_done_tag,
                 cw_seen[sd_done_tag]
                 ));
      end
      if (rc_cw_valid && rc_cw_ready) cw_seen[rc_cw_tag]++;
      if (tw_valid) begin
        allocated[tw_tag] = 1'b1;
        cw_seen[tw_tag]   = 0;
      end
    end
  end

  a_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(p0_gnt) && (!tw_valid || p0_gnt[0]))
  else chk_fail($sformatf("%m: event grant %b", p0_gnt));

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) tw_valid |-> !pc_open[tw_tag])
  else chk_fail($sformatf("%m: allocation of open tag %0d", tw_tag));

  a_sd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_done_valid && !sd_done_ready |=> sd_done_valid && $stable(
      {sd_done_tag, sd_done_status}
  ))
  else chk_fail($sformatf("%m: sd_done changed before ready"));

  a_cw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_cw_valid && !rc_cw_ready |=> rc_cw_valid && $stable(
      {rc_cw_tag, rc_cw_cw}
  ))
  else chk_fail($sformatf("%m: rc_cw changed before ready"));

  a_sd_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_done_valid && sd_done_ready |-> pc_open[sd_done_tag])
  else chk_fail($sformatf("%m: array result for tag %0d, which is not open", sd_done_tag));

  a_cw_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_cw_valid && rc_cw_ready |-> pc_open[rc_cw_tag])
  else chk_fail($sformatf("%m: codeword report for tag %0d, which is not open", rc_cw_tag));

  a_cq_room :
  assert property (@(posedge clk) disable iff (!rst_n) pc_done_valid |-> cq_wr_ready)
  else chk_fail($sformatf("%m: completion queue written while full"));

endmodule

bind bnf_qm_piece bnf_qm_piece_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_bnf_qm_piece_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tw_valid      (tw_valid),
    .tw_tag        (tw_tag),
    .sd_done_valid (sd_done_valid),
    .sd_done_ready (sd_done_ready),
    .sd_done_tag   (sd_done_tag),
    .sd_done_status(sd_done_status),
    .rc_cw_valid   (rc_cw_valid),
    .rc_cw_ready   (rc_cw_ready),
    .rc_cw_tag     (rc_cw_tag),
    .rc_cw_cw      (rc_cw_cw),
    .p0_gnt        (p0_gnt),
    .pc_open       (pc_open),
    .pc_done_valid (pc_done_valid),
    .pc_done_tag   (pc_done_tag),
    .cq_wr_ready   (cq_wr_ready)
);
