// bnf_qm_intake_chk: bound checker of bnf_qm_intake.
//
// Grants are one-hot, only in IDLE with a free tag; every grant is followed by exactly one
// tag-table write before the next grant; the free list is never written while full, and free
// plus held tags (per ring and by member reads) always equal NUM_TAGS once it is filled; a free
// is marked as a member read's exactly when it frees a tag handed to a member read; the
// dispatch push is held until ready. A shadow bit per tag (set by the tag-table write that hands the tag out, cleared by
// its free): a free names a held tag, a tag handed out or in flight (READ to the first WRITE
// cycle) is not held, and free plus in flight plus held tags equal NUM_TAGS (the properties of
// the tag free-list proof, dv/formal/bnf_qm_intake_formal.sv).
module bnf_qm_intake_chk #(
    parameter int NUM_TAGS = 64,
    parameter int AXI_AW   = 48
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [                       3:0] in_gnt,
    input logic                              in_grant,
    input logic [                       2:0] in_state_q,
    input logic                              fl_rd_valid,
    input logic                              fl_wr_valid,
    input logic                              fl_wr_ready,
    input logic [        $clog2(NUM_TAGS):0] fl_count,
    input logic [4*($clog2(NUM_TAGS)+1)-1:0] rs_used_q,
    input logic [        $clog2(NUM_TAGS):0] rs_mem_q,
    input logic                              in_mem_q,
    input logic                              tw_valid,
    input logic [      $clog2(NUM_TAGS)-1:0] tw_tag,
    input logic                              fr_valid,
    input logic [      $clog2(NUM_TAGS)-1:0] fr_tag,
    input logic                              fr_member,
    input logic                              dp_valid,
    input logic                              dp_ready,
    input logic [                       3:0] dp_kind,
    input logic [                       3:0] dp_cw_cnt
);

  import bnf_chk_pkg::chk_fail;

  localparam int CNT_W = $clog2(NUM_TAGS) + 1;
  localparam logic [2:0] IN_INIT = 3'd0;
  localparam logic [2:0] IN_IDLE = 3'd1;
  localparam logic [2:0] IN_READ = 3'd2;
  localparam logic [2:0] IN_LAST = 3'd3;
  localparam logic [2:0] IN_DEC = 3'd4;

  int unsigned pend_writes;
  int unsigned held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_writes = 0;
    end else begin
      if (in_grant) begin
        if (pend_writes != 0) chk_fail($sformatf("%m: grant before the last tag-table write"));
        pend_writes++;
      end
      if (tw_valid) begin
        if (pend_writes == 0) chk_fail($sformatf("%m: tag-table write without a grant"));
        else pend_writes--;
      end
    end
  end

  always_comb begin
    held = int'(rs_mem_q);
    for (int r = 0; r < 4; r++) held += int'(rs_used_q[r*CNT_W+:CNT_W]);
  end

  a_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      in_gnt
  ) && (!in_grant || (in_state_q == IN_IDLE && fl_rd_valid)))
  else chk_fail($sformatf("%m: grant not one-hot, outside IDLE or without a free tag"));

  a_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) fl_wr_valid |-> fl_wr_ready)
  else chk_fail($sformatf("%m: free list written while full"));

  a_tag_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_state_q != IN_INIT |-> int'(fl_count) + held == NUM_TAGS)
  else chk_fail($sformatf("%m: %0d free and %0d held tags", fl_count, held));

  a_dp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_valid && !dp_ready |=> dp_valid && $stable(
      {dp_kind, dp_cw_cnt}
  ))
  else chk_fail($sformatf("%m: dispatch push dropped before ready"));

  // Shadow of the held tags, and of those held by member reads.
  logic        [NUM_TAGS-1:0] held_tag;
  logic        [NUM_TAGS-1:0] member_tag;
  logic                       in_fly;
  int unsigned                held_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_tag   <= '0;
      member_tag <= '0;
    end else begin
      if (tw_valid) begin
        held_tag[tw_tag]   <= 1'b1;
        member_tag[tw_tag] <= in_mem_q;
      end
      if (fr_valid) begin
        held_tag[fr_tag]   <= 1'b0;
        member_tag[fr_tag] <= 1'b0;
      end
    end
  end

  a_free_member :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid |-> fr_member == member_tag[fr_tag])
  else
    chk_fail($sformatf(
             "%m: free of tag %0d marked member %0d, handed out as member %0d",
             fr_tag,
             fr_member,
             member_tag[fr_tag]
             ));

  assign in_fly = (in_state_q == IN_READ) || (in_state_q == IN_LAST) || (in_state_q == IN_DEC)
      || tw_valid;
  assign held_cnt = $countones(held_tag);

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid |-> held_tag[fr_tag])
  else chk_fail($sformatf("%m: free of tag %0d, which is not held", fr_tag));

  a_tag_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) tw_valid |-> !held_tag[tw_tag])
  else chk_fail($sformatf("%m: tag %0d handed out while held", tw_tag));

  a_fly_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_fly |-> !held_tag[tw_tag])
  else chk_fail($sformatf("%m: tag %0d in flight while held", tw_tag));

  a_tags_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_state_q != IN_INIT |-> int'(fl_count) + int'(in_fly) + held_cnt == NUM_TAGS)
  else
    chk_fail($sformatf("%m: %0d free, %0d in flight and %0d held tags", fl_count, in_fly, held_cnt
             ));

endmodule

bind bnf_qm_intake bnf_qm_intake_chk #(
    .NUM_TAGS(NUM_TAGS),
    .AXI_AW  (AXI_AW)
) u_bnf_qm_intake_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_gnt     (in_gnt),
    .in_grant   (in_grant || in_mgrant),
    .in_state_q (in_state_q),
    .fl_rd_valid(fl_rd_valid),
    .fl_wr_valid(fl_wr_valid),
    .fl_wr_ready(fl_wr_ready),
    .fl_count   (fl_count),
    .rs_used_q  (rs_used_q),
    .rs_mem_q   (rs_mem_q),
    .in_mem_q   (in_mem_q),
    .tw_valid   (tw_valid),
    .tw_tag     (tw_tag),
    .fr_valid   (fr_valid),
    .fr_tag     (fr_tag),
    .fr_member  (fr_member),
    .dp_valid   (dp_valid),
    .dp_ready   (dp_ready),
    .dp_kind    (dp_kind),
    .dp_cw_cnt  (dp_cw_cnt)
);
