// bnf_dma_s2h_chk: bound checker of bnf_dma_s2h.
//
// Checks the handshakes (rc_s2h as a source rule on the recovery controller; AW, W, buffer read
// request, free and ds_done as driven here: valid and payload held until ready), the AW burst
// rules (IDs 11-15, at most 16 beats, aligned, no 4 KiB crossing), that every burst carries
// exactly awlen + 1 W beats with wlast on the last, and that each accepted sector frees its
// slot once and then reports once, for a context that was accepted. A rebuild member sector
// issues its bursts without AW (be_issue is bound to the bursts that have one); a rebuilt sector
// of the rebuild engine frees no slot and reports to the engine, not on ds_done.
module bnf_dma_s2h_chk #(
    parameter int NUM_TAGS  = 64,
    parameter int AXI_DW    = 128,
    parameter int AXI_AW    = 48,
    parameter int Z_MAX     = 128,
    parameter int BC_MAX    = 144,
    parameter int BUF_SLOTS = 128
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   rc_s2h_valid,
    input logic                                   rc_s2h_ready,
    input logic [           $clog2(NUM_TAGS)-1:0] rc_s2h_tag,
    input logic [          $clog2(BUF_SLOTS)-1:0] rc_s2h_ctx,
    input logic [          $clog2(BUF_SLOTS)-1:0] rc_s2h_slot,
    input logic [                            2:0] rc_s2h_cw,
    input logic                                   ds_rreq_valid,
    input logic                                   ds_rreq_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] ds_rreq_slot,
    input logic [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ds_rreq_word,
    input logic [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ds_rreq_len,
    input logic                                   ds_free_valid,
    input logic                                   ds_free_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] ds_free_slot,
    input logic                                   ds_aw_valid,
    input logic                                   ds_aw_ready,
    input logic [                            3:0] ds_aw_id,
    input logic [                     AXI_AW-1:0] ds_aw_addr,
    input logic [                            7:0] ds_aw_len,
    input logic                                   ds_w_valid,
    input logic                                   ds_w_ready,
    input logic [                     AXI_DW-1:0] ds_w_data,
    input logic                                   ds_w_last,
    input logic                                   ds_done_valid,
    input logic                                   ds_done_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] ds_done_ctx,
    input logic [                            7:0] ds_done_status,
    input logic                                   be_issue,
    input logic [                            7:0] aw_len_q
);

  import bnf_chk_pkg::chk_fail;

  localparam int NBY = AXI_DW / 8;

  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  int lens[$];
  int beat;
  logic issue_d;
  bit open_ctx[int];
  int frees;
  int dones;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lens.delete();
      open_ctx.delete();
      beat    <= 0;
      issue_d <= 1'b0;
      frees   <= 0;
      dones   <= 0;
    end else if (seen_reset) begin
      issue_d <= be_issue;
      // W beats of the issued bursts, in issue order (the AW register loads with the issue).
      if (ds_w_valid && ds_w_ready) begin
        if (lens.size() == 0 && !issue_d) begin
          chk_fail($sformatf("%m: W beat without an issued burst"));
        end else begin
          int len;
          len = (lens.size() != 0) ? lens[0] : int'(aw_len_q);
          if (ds_w_last != (beat == len))
            chk_fail($sformatf(
                     "%m: wlast %0b at beat %0d of a %0d-beat burst", ds_w_last, beat, len + 1));
          if (ds_w_last) begin
            beat <= 0;
            if (lens.size() != 0) void'(lens.pop_front());
            else chk_fail($sformatf("%m: burst ended before it was issued"));
          end else begin
            beat <= beat + 1;
          end
        end
      end
      if (issue_d) lens.push_back(int'(aw_len_q));
      // one free, then one report, per accepted sector
      if (ds_free_valid && ds_free_ready) frees <= frees + 1;
      if (ds_done_valid && ds_done_ready) begin
        if (!open_ctx.exists(int'(ds_done_ctx)))
          chk_fail($sformatf("%m: ds_done for context %0d, which was not accepted", ds_done_ctx));
        else open_ctx.delete(int'(ds_done_ctx));
        if (frees != dones + 1) chk_fail($sformatf("%m: ds_done without its slot free"));
        dones <= dones + 1;
      end
      if (rc_s2h_valid && rc_s2h_ready) begin
        if (open_ctx.exists(int'(rc_s2h_ctx)))
          chk_fail($sformatf("%m: context %0d accepted twice", rc_s2h_ctx));
        open_ctx[int'(rc_s2h_ctx)] = 1'b1;
      end
    end
  end

  a_s2h_source :
  assert property (@(posedge clk) disable iff (chk_off)
      rc_s2h_valid && !rc_s2h_ready |=> rc_s2h_valid
      && $stable(
      {rc_s2h_tag, rc_s2h_ctx, rc_s2h_slot, rc_s2h_cw}
  ))
  else chk_fail($sformatf("%m: rc_s2h dropped or changed before ready"));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ds_aw_valid && !ds_aw_ready |=> ds_aw_valid && $stable(
      {ds_aw_id, ds_aw_addr, ds_aw_len}
  ))
  else chk_fail($sformatf("%m: AW dropped or changed before ready"));

  a_aw_burst :
  assert property (@(posedge clk) disable iff (chk_off)
      ds_aw_valid |-> ds_aw_id >= 4'd11 && ds_aw_len <= 8'd15 && (int'(ds_aw_addr[11:0]) % NBY) == 0
      && int'(ds_aw_addr[11:0]) + (int'(ds_aw_len) + 1) * NBY <= 4096)
  else
    chk_fail($sformatf("%m: illegal AW: id %0d addr %h len %0d", ds_aw_id, ds_aw_addr, ds_aw_len));

  a_w_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ds_w_valid && !ds_w_ready |=> ds_w_valid && $stable(
      {ds_w_data, ds_w_last}
  ))
  else chk_fail($sformatf("%m: W dropped or changed before ready"));

  a_rreq_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ds_rreq_valid && !ds_rreq_ready |=> ds_rreq_valid
      && $stable(
      {ds_rreq_slot, ds_rreq_word, ds_rreq_len}
  ))
  else chk_fail($sformatf("%m: buffer read request dropped or changed before ready"));

  a_free_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ds_free_valid && !ds_free_ready |=> ds_free_valid && $stable(
      ds_free_slot
  ))
  else chk_fail($sformatf("%m: free dropped or changed before ready"));

  a_done_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ds_done_valid && !ds_done_ready |=> ds_done_valid && $stable(
      {ds_done_ctx, ds_done_status}
  ))
  else chk_fail($sformatf("%m: ds_done dropped or changed before ready"));

endmodule

bind bnf_dma_s2h bnf_dma_s2h_chk #(
    .NUM_TAGS (NUM_TAGS),
    .AXI_DW   (AXI_DW),
    .AXI_AW   (AXI_AW),
    .Z_MAX    (Z_MAX),
    .BC_MAX   (BC_MAX),
    .BUF_SLOTS(BUF_SLOTS)
) u_bnf_dma_s2h_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rc_s2h_valid  (rc_s2h_valid),
    .rc_s2h_ready  (rc_s2h_ready),
    .rc_s2h_tag    (rc_s2h_tag),
    .rc_s2h_ctx    (rc_s2h_ctx),
    .rc_s2h_slot   (rc_s2h_slot),
    .rc_s2h_cw     (rc_s2h_cw),
    .ds_rreq_valid (ds_rreq_valid),
    .ds_rreq_ready (ds_rreq_ready),
    .ds_rreq_slot  (ds_rreq_slot),
    .ds_rreq_word  (ds_rreq_word),
    .ds_rreq_len   (ds_rreq_len),
    .ds_free_valid (ds_free_valid),
    .ds_free_ready (ds_free_ready),
    .ds_free_slot  (ds_free_slot),
    .ds_aw_valid   (ds_aw_valid),
    .ds_aw_ready   (ds_aw_ready),
    .ds_aw_id      (ds_aw_id),
    .ds_aw_addr    (ds_aw_addr),
    .ds_aw_len     (ds_aw_len),
    .ds_w_valid    (ds_w_valid),
    .ds_w_ready    (ds_w_ready),
    .ds_w_data     (ds_w_data),
    .ds_w_last     (ds_w_last),
    .ds_done_valid (ds_done_valid),
    .ds_done_ready (ds_done_ready),
    .ds_done_ctx   (ds_done_ctx),
    .ds_done_status(ds_done_status),
    .be_issue      (be_issue && !cx_memb_q[be_ctx_q]),
    .aw_len_q      (aw_len_q)
);
