// bnf_buf_wr_port_chk: bound checker of bnf_buf_wr_port.
//
// Checks the agent's write handshake (valid and payload held until ready), that a grant only
// comes to a presented access, and that the bank and bank address of every queued write follow
// the mapping of the specification ("Interfaces", "Buffer agent port"): bank (slot + word) mod
// BANKS, address slot * WPB + word / BANKS.
module bnf_buf_wr_port_chk #(
    parameter int SLOT_W = 7,
    parameter int WORD_W = 8,
    parameter int W      = 128,
    parameter int BKW    = 2,
    parameter int WPB    = 36,
    parameter int ADDR_W = 13,
    parameter int DEPTH  = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_valid,
    input logic              wr_ready,
    input logic [SLOT_W-1:0] wr_slot,
    input logic [WORD_W-1:0] wr_word,
    input logic [     W-1:0] wr_data,
    input logic              acc_valid,
    input logic [   BKW-1:0] acc_bank,
    input logic [ADDR_W-1:0] acc_addr,
    input logic              acc_gnt
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  // Reference mapping of the queued writes, in order.
  typedef struct {
    int bank;
    int addr;
  } acc_t;
  acc_t model_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else if (seen_reset) begin
      if (acc_valid && model_q.size() != 0) begin
        if (int'(acc_bank) != model_q[0].bank || int'(acc_addr) != model_q[0].addr) begin
          chk_fail($sformatf(
                   "%m: access to bank %0d address %0d, expected %0d %0d",
                   acc_bank,
                   acc_addr,
                   model_q[0].bank,
                   model_q[0].addr
                   ));
        end
      end
      if (acc_gnt && model_q.size() != 0) void'(model_q.pop_front());
      if (wr_valid && wr_ready) begin
        acc_t e;
        e.bank = (int'(wr_slot) + int'(wr_word)) % (1 << BKW);
        e.addr = int'(wr_slot) * WPB + int'(wr_word) / (1 << BKW);
        model_q.push_back(e);
      end
    end
  end

  a_wr_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      {wr_slot, wr_word, wr_data}
  ))
  else chk_fail($sformatf("%m: write dropped or changed before wr_ready"));

  a_word_range :
  assert property (@(posedge clk) disable iff (chk_off)
      wr_valid |-> int'(wr_word) < WPB * (1 << BKW))
  else chk_fail($sformatf("%m: write of word %0d outside the slot", wr_word));

  a_gnt_to_valid :
  assert property (@(posedge clk) disable iff (chk_off) acc_gnt |-> acc_valid)
  else chk_fail($sformatf("%m: grant without an access"));

endmodule

bind bnf_buf_wr_port bnf_buf_wr_port_chk #(
    .SLOT_W(SLOT_W),
    .WORD_W(WORD_W),
    .W     (W),
    .BKW   (BKW),
    .WPB   (WPB),
    .ADDR_W(ADDR_W),
    .DEPTH (DEPTH)
) u_bnf_buf_wr_port_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_valid (wr_valid),
    .wr_ready (wr_ready),
    .wr_slot  (wr_slot),
    .wr_word  (wr_word),
    .wr_data  (wr_data),
    .acc_valid(acc_valid),
    .acc_bank (acc_bank),
    .acc_addr (acc_addr),
    .acc_gnt  (acc_gnt)
);
