// bnf_xor_store_chk: bound checker of bnf_xor_store (the Cross-die XOR parity page, "Checks").
//
// The readout request and the readout words are held with their payload until taken; the
// output FIFO is never pushed full; a readout word comes only for a request taken; accumulate
// and readout contexts are below XOR_CTX; accumulate words of a sector come in order (a word
// other than 0 follows the previous word of the same sector); no bank takes two accesses in a
// cycle (a readout read only on a bank without an accumulate access, a stage-1 write never
// with a stage-0 read of its bank); the handshakes are never unknown.
module bnf_xor_store_chk #(
    parameter int XOR_CTX = 4,
    parameter int WORD_W  = 10,
    parameter int IW      = 130
) (
    input logic              clk,
    input logic              rst_n,
    input logic              xa_valid,
    input logic [       3:0] xa_ctx,
    input logic [       2:0] xa_sec,
    input logic [WORD_W-1:0] xa_word,
    input logic              xr_req_valid,
    input logic              xr_req_ready,
    input logic [       3:0] xr_req_ctx,
    input logic [       2:0] xr_req_sec,
    input logic              xr_valid,
    input logic              xr_ready,
    input logic              xr_last,
    input logic              ro_ret_q,
    input logic              of_wr_ready,
    input logic              ro_rd,
    input logic              ro_bank,
    input logic              a0_rd,
    input logic              a0_bank,
    input logic              a1_wr,
    input logic              a1_bank_q,
    input logic              xc_valid,
    input logic [       3:0] xc_ctx
);

  import bnf_chk_pkg::chk_fail;

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) xr_req_valid && !xr_req_ready |=>
                   xr_req_valid && $stable(
      {xr_req_ctx, xr_req_sec}
  ))
  else chk_fail($sformatf("%m: readout request dropped or changed before it was taken"));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) xr_valid && !xr_ready |=> xr_valid)
  else chk_fail($sformatf("%m: readout word withdrawn before it was taken"));

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) ro_ret_q |-> of_wr_ready)
  else chk_fail($sformatf("%m: readout word pushed into a full output FIFO"));

  logic ctx_ok;
  assign ctx_ok = (!xa_valid || (int'(xa_ctx) < XOR_CTX)) &&
      (!xr_req_valid || (int'(xr_req_ctx) < XOR_CTX)) && (!xc_valid || (int'(xc_ctx) < XOR_CTX));

  a_ctx_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_ok)
  else chk_fail($sformatf("%m: context not below XOR_CTX"));

  a_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) xa_valid |-> (int'(xa_word) < IW))
  else chk_fail($sformatf("%m: accumulate word %0d not below %0d", xa_word, IW));

  a_bank_ro :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ro_rd |-> !(a0_rd && (a0_bank == ro_bank)) && !(a1_wr && (a1_bank_q == ro_bank)))
  else chk_fail($sformatf("%m: readout read on a bank the accumulate uses"));

  a_bank_acc :
  assert property (@(posedge clk) disable iff (!rst_n) !(a1_wr && a0_rd && (a1_bank_q == a0_bank)))
  else chk_fail($sformatf("%m: accumulate write and read on one bank in a cycle"));

  // Order of the accumulate words of a sector.
  logic              pv_valid;
  logic [       3:0] pv_ctx;
  logic [       2:0] pv_sec;
  logic [WORD_W-1:0] pv_word;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv_valid <= 1'b0;
    end else if (xa_valid) begin
      pv_valid <= 1'b1;
      pv_ctx   <= xa_ctx;
      pv_sec   <= xa_sec;
      pv_word  <= xa_word;
    end
  end

  logic next_ok;
  assign next_ok = pv_valid && (pv_ctx == xa_ctx) && (pv_sec == xa_sec) &&
      (pv_word + 1'b1 == xa_word);

  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n) xa_valid && (xa_word != '0) |-> next_ok)
  else
    chk_fail(
        $sformatf(
        "%m: accumulate word %0d of context %0d sector %0d out of order", xa_word, xa_ctx, xa_sec));

  // Readout words owed: IW per request taken.
  int owed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= 0;
    end else begin
      owed <= owed + ((xr_req_valid && xr_req_ready) ? IW : 0) - ((xr_valid && xr_ready) ? 1 : 0);
    end
  end

  a_word_owed :
  assert property (@(posedge clk) disable iff (!rst_n) xr_valid && xr_ready |-> (owed > 0))
  else chk_fail($sformatf("%m: readout word without a request"));

  a_last :
  assert property (@(posedge clk) disable iff (!rst_n) xr_valid && xr_ready && xr_last |->
                   (((owed - 1) % IW) == 0))
  else chk_fail($sformatf("%m: xr_last not on a sector's last word"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {xa_valid, xr_req_valid, xr_req_ready, xr_valid, xr_ready, xc_valid}
  ))
  else chk_fail($sformatf("%m: unknown handshake"));

endmodule

bind bnf_xor_store bnf_xor_store_chk #(
    .XOR_CTX(XOR_CTX),
    .WORD_W (WORD_W),
    .IW     (IW)
) u_bnf_xor_store_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .xa_valid    (xa_valid),
    .xa_ctx      (xa_ctx),
    .xa_sec      (xa_sec),
    .xa_word     (xa_word),
    .xr_req_valid(xr_req_valid),
    .xr_req_ready(xr_req_ready),
    .xr_req_ctx  (xr_req_ctx),
    .xr_req_sec  (xr_req_sec),
    .xr_valid    (xr_valid),
    .xr_ready    (xr_ready),
    .xr_last     (xr_last),
    .ro_ret_q    (ro_ret_q),
    .of_wr_ready (of_wr_ready),
    .ro_rd       (ro_rd),
    .ro_bank     (ro_bank),
    .a0_rd       (a0_rd),
    .a0_bank     (a0_bank),
    .a1_wr       (a1_wr),
    .a1_bank_q   (a1_bank_q),
    .xc_valid    (xc_valid),
    .xc_ctx      (xc_ctx)
);
