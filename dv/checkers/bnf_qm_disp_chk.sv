// bnf_qm_disp_chk: bound checker of bnf_qm_disp.
//
// qm_cmd_*, qm_h2s_* and fc_* are held until ready; a command is dropped only when it is not a
// program, its tag is aborted and nothing has been offered to the scheduler for it; no command
// is offered for a tag that was aborted before it reached the output register. Staging queue: a
// program's push always finds room and names a tag that has no job queued or at the head (a
// shadow bit per tag, set by the push, cleared when qm_h2s takes the job), qm_h2s offers
// only a tag with a queued job, and no program is pushed while the staging window is full (the
// intake grants no program then, so the window never holds more than its limit).
module bnf_qm_disp_chk #(
    parameter int NUM_TAGS = 64,
    parameter int AXI_AW   = 48
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        qm_cmd_valid,
    input logic                        qm_cmd_ready,
    input logic [$clog2(NUM_TAGS)-1:0] qm_cmd_tag,
    input logic [                 3:0] qm_cmd_kind,
    input logic [                19:0] qm_cmd_row,
    input logic                        qm_h2s_valid,
    input logic                        qm_h2s_ready,
    input logic [$clog2(NUM_TAGS)-1:0] qm_h2s_tag,
    input logic [          AXI_AW-1:0] qm_h2s_daddr,
    input logic                        fc_valid,
    input logic                        fc_ready,
    input logic [$clog2(NUM_TAGS)-1:0] fc_tag,
    input logic                        hd_drop,
    input logic                        hd_load,
    input logic                        hd_is_prog,
    input logic [$clog2(NUM_TAGS)-1:0] hd_tag,
    input logic [        NUM_TAGS-1:0] ab_aborted,
    input logic                        dq_h2s_push,
    input logic                        dq_h2s_wr_ready,
    input logic [$clog2(NUM_TAGS)-1:0] dp_tag,
    input logic                        dp_stg_full
);

  import bnf_chk_pkg::chk_fail;

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qm_cmd_valid && !qm_cmd_ready |=> qm_cmd_valid &&
      $stable(
      {qm_cmd_tag, qm_cmd_kind, qm_cmd_row}
  ))
  else chk_fail($sformatf("%m: command changed before ready"));

  a_h2s_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qm_h2s_valid && !qm_h2s_ready |=> qm_h2s_valid && $stable(
      {qm_h2s_tag, qm_h2s_daddr}
  ))
  else chk_fail($sformatf("%m: staging job changed before ready"));

  a_fc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_valid && !fc_ready |=> fc_valid && $stable(
      fc_tag
  ))
  else chk_fail($sformatf("%m: forced completion changed before ready"));

  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_drop |-> !hd_is_prog && ab_aborted[hd_tag] && !qm_cmd_valid)
  else chk_fail($sformatf("%m: command dropped without cause"));

  a_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_load |-> hd_is_prog || !ab_aborted[hd_tag])
  else chk_fail($sformatf("%m: aborted command offered to the scheduler"));

  // Tags with a staging job in the queue or at its head.
  logic [NUM_TAGS-1:0] h2s_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2s_held <= '0;
    end else begin
      if (qm_h2s_valid && qm_h2s_ready) h2s_held[qm_h2s_tag] <= 1'b0;
      if (dq_h2s_push) h2s_held[dp_tag] <= 1'b1;
    end
  end

  a_h2s_room :
  assert property (@(posedge clk) disable iff (!rst_n) dq_h2s_push |-> dq_h2s_wr_ready)
  else chk_fail($sformatf("%m: staging queue full at the push of tag %0d", dp_tag));

  a_h2s_window :
  assert property (@(posedge clk) disable iff (!rst_n) dq_h2s_push |-> !dp_stg_full)
  else chk_fail($sformatf("%m: program of tag %0d pushed into a full staging window", dp_tag));

  a_h2s_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) dq_h2s_push |-> !h2s_held[dp_tag])
  else chk_fail($sformatf("%m: staging job pushed for tag %0d, which has one queued", dp_tag));

  a_h2s_queued :
  assert property (@(posedge clk) disable iff (!rst_n) qm_h2s_valid |-> h2s_held[qm_h2s_tag])
  else chk_fail($sformatf("%m: staging job offered for tag %0d, which has none", qm_h2s_tag));

  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(hd_drop && hd_load))
  else chk_fail($sformatf("%m: command both dropped and offered"));

endmodule

bind bnf_qm_disp bnf_qm_disp_chk #(
    .NUM_TAGS(NUM_TAGS),
    .AXI_AW  (AXI_AW)
) u_bnf_qm_disp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .qm_cmd_valid   (qm_cmd_valid),
    .qm_cmd_ready   (qm_cmd_ready),
    .qm_cmd_tag     (qm_cmd_tag),
    .qm_cmd_kind    (qm_cmd_kind),
    .qm_cmd_row     (qm_cmd_row),
    .qm_h2s_valid   (qm_h2s_valid),
    .qm_h2s_ready   (qm_h2s_ready),
    .qm_h2s_tag     (qm_h2s_tag),
    .qm_h2s_daddr   (qm_h2s_daddr),
    .fc_valid       (fc_valid),
    .fc_ready       (fc_ready),
    .fc_tag         (fc_tag),
    .hd_drop        (hd_drop),
    .hd_load        (hd_load),
    .hd_is_prog     (hd_is_prog),
    .hd_tag         (hd_tag),
    .ab_aborted     (ab_aborted),
    .dq_h2s_push    (dq_h2s_push),
    .dq_h2s_wr_ready(dq_h2s_wr_ready),
    .dp_tag         (dp_tag),
    .dp_stg_full    (dp_stg_full)
);
