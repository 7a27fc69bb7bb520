// bnf_qm_cpl_chk: bound checker of bnf_qm_cpl.
//
// AW and W are held until ready; every write is one beat inside the completion ring, which
// starts at CQ_BASE with its low four bits ignored (the entry at 128 bits; at 64 bits words 2-3
// at +8, then words 0-1 at the entry); the write that carries the phase bit (at 64 bits) starts
// only after the write of words 2-3 to the same entry has had an OKAY response and no other
// write is outstanding; the tail stays inside the ring; a write response always has its
// outstanding entry; the outstanding and log queues are never written while full; the tail
// moves only for an issued entry, and the phase only at the wrap.
module bnf_qm_cpl_chk #(
    parameter int NUM_TAGS = 64,
    parameter int AXI_DW   = 128,
    parameter int AXI_AW   = 48
) (
    input logic              clk,
    input logic              rst_n,
    input logic [      63:0] cfg_cq_base,
    input logic [      15:0] cfg_cq_size,
    input logic [      15:0] sts_cq_tail,
    input logic              sts_cq_phase,
    input logic              qc_aw_valid,
    input logic              qc_aw_ready,
    input logic [AXI_AW-1:0] qc_aw_addr,
    input logic [       7:0] qc_aw_len,
    input logic              qc_w_valid,
    input logic              qc_w_ready,
    input logic [AXI_DW-1:0] qc_w_data,
    input logic              qc_w_last,
    input logic              qc_b_valid,
    input logic              qc_b_ready,
    input logic [       1:0] qc_b_resp,
    input logic              ob_rd_valid,
    input logic              ob_wr_ready,
    input logic              cw_issue,
    input logic              ob_wr_valid,
    input logic              lq_wr_valid,
    input logic              lq_wr_ready
);

  import bnf_chk_pkg::chk_fail;

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qc_aw_valid && !qc_aw_ready |=> qc_aw_valid && $stable(
      qc_aw_addr
  ))
  else chk_fail($sformatf("%m: AW changed before ready"));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qc_w_valid && !qc_w_ready |=> qc_w_valid && $stable(
      {qc_w_data, qc_w_last}
  ))
  else chk_fail($sformatf("%m: W changed before ready"));

  localparam bit SPLIT = (AXI_DW == 64);

  // The ring starts at the base with its low four bits (and the bits above AXI_AW) ignored.
  logic [AXI_AW-1:0] ring_lo;
  logic [  AXI_AW:0] ring_hi;
  assign ring_lo = {cfg_cq_base[AXI_AW-1:4], 4'd0};
  assign ring_hi = {1'b0, ring_lo} + {{(AXI_AW - 19) {1'b0}}, cfg_cq_size, 4'd0};

  a_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      qc_aw_valid |-> (qc_aw_addr[3:0] == 4'd0 || (SPLIT && qc_aw_addr[3:0] == 4'd8)) &&
      qc_aw_len == 8'd0 && qc_aw_addr >= ring_lo && {1'b0, qc_aw_addr} < ring_hi)
  else
    chk_fail($sformatf(
             "%m: entry write %h (len %0d) outside the ring [%h, %h)",
             qc_aw_addr,
             qc_aw_len,
             ring_lo,
             ring_hi
             ));

  // Phase ordering at a 64-bit port, from the port's handshakes only: writes in flight, the
  // address of the previous write and whether the last response was OKAY.
  int unsigned              wr_outst;
  logic        [AXI_AW-1:0] prev_addr;
  logic                     prev_ok;
  logic                     aw_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_outst  <= 0;
      prev_addr <= '1;
      prev_ok   <= 1'b0;
      aw_first  <= 1'b1;
    end else begin
      wr_outst <= wr_outst + (qc_aw_valid && qc_aw_ready) - (qc_b_valid && qc_b_ready);
      if (qc_aw_valid && qc_aw_ready) prev_addr <= qc_aw_addr;
      if (qc_b_valid && qc_b_ready) prev_ok <= (qc_b_resp == 2'b00);
      aw_first <= !qc_aw_valid || qc_aw_ready;
    end
  end

  if (SPLIT) begin : g_split
    a_phase_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        qc_aw_valid && aw_first && qc_aw_addr[3:0] == 4'd0 |->
        wr_outst == 0 && prev_ok && prev_addr == (qc_aw_addr | 8))
    else
      chk_fail($sformatf(
               "%m: phase half of entry %h before the OKAY of its words 2-3 (%0d in flight)",
               qc_aw_addr,
               wr_outst
               ));
  end

  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_cq_size >= 16'd2 |-> sts_cq_tail < cfg_cq_size)
  else chk_fail($sformatf("%m: tail %0d outside the ring", sts_cq_tail));

  a_tail_moves :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $changed(
      sts_cq_tail
  ) && $past(
      cfg_cq_size
  ) != 16'd0 |-> $past(
      cw_issue
  ))
  else chk_fail($sformatf("%m: tail moved without an entry"));

  a_phase :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $changed(
      sts_cq_phase
  ) && $past(
      cfg_cq_size
  ) != 16'd0 |-> sts_cq_tail == 16'd0)
  else chk_fail($sformatf("%m: phase changed away from the wrap"));

  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) qc_b_valid && qc_b_ready |-> ob_rd_valid)
  else chk_fail($sformatf("%m: write response without an outstanding entry"));

  a_queues :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ob_wr_valid || ob_wr_ready) && (!lq_wr_valid || lq_wr_ready))
  else chk_fail($sformatf("%m: outstanding or log queue written while full"));

endmodule

bind bnf_qm_cpl bnf_qm_cpl_chk #(
    .NUM_TAGS(NUM_TAGS),
    .AXI_DW  (AXI_DW),
    .AXI_AW  (AXI_AW)
) u_bnf_qm_cpl_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_cq_base (cfg_cq_base),
    .cfg_cq_size (cfg_cq_size),
    .sts_cq_tail (sts_cq_tail),
    .sts_cq_phase(sts_cq_phase),
    .qc_aw_valid (qc_aw_valid),
    .qc_aw_ready (qc_aw_ready),
    .qc_aw_addr  (qc_aw_addr),
    .qc_aw_len   (qc_aw_len),
    .qc_w_valid  (qc_w_valid),
    .qc_w_ready  (qc_w_ready),
    .qc_w_data   (qc_w_data),
    .qc_w_last   (qc_w_last),
    .qc_b_valid  (qc_b_valid),
    .qc_b_ready  (qc_b_ready),
    .qc_b_resp   (qc_b_resp),
    .ob_rd_valid (ob_rd_valid),
    .ob_wr_ready (ob_wr_ready),
    .cw_issue    (cw_issue),
    .ob_wr_valid (ob_wr_valid),
    .lq_wr_valid (lq_wr_valid),
    .lq_wr_ready (lq_wr_ready)
);
