// bnf_buf_rd_port_chk: bound checker of bnf_buf_rd_port.
//
// Checks the agent's read request handshake, that a request stays inside its slot, that the
// words issued to the banks follow the mapping (bank (slot + word) mod BANKS, address
// slot * WPB + word / BANKS) in request order, that the returned words come back with last on
// the final word of each request, that the read data is held until taken, that a read return
// always finds room (the credits), that a
// grant only comes to a presented access, and that no word is issued while the barrier waits.
module bnf_buf_rd_port_chk #(
    parameter int SLOT_W    = 7,
    parameter int WORD_W    = 8,
    parameter int W         = 128,
    parameter int BKW       = 2,
    parameter int WPB       = 36,
    parameter int ADDR_W    = 13,
    parameter int NWR       = 13,
    parameter int PW        = 3,
    parameter int REQ_DEPTH = 2,
    parameter int RET_DEPTH = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rreq_valid,
    input logic              rreq_ready,
    input logic [SLOT_W-1:0] rreq_slot,
    input logic [WORD_W-1:0] rreq_word,
    input logic [WORD_W-1:0] rreq_len,
    input logic              rdat_valid,
    input logic              rdat_ready,
    input logic [     W-1:0] rdat_data,
    input logic              rdat_last,
    input logic              acc_valid,
    input logic [   BKW-1:0] acc_bank,
    input logic [ADDR_W-1:0] acc_addr,
    input logic              acc_last,
    input logic              acc_gnt,
    input logic              ret_valid,
    input logic              rp_ret_ready,
    input logic              rp_clear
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

  // Reference of the words to issue (bank, address, last) and of the words to return (last).
  typedef struct {
    int bank;
    int addr;
    bit last;
  } acc_t;
  acc_t issue_q[$];
  bit   ret_q  [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q.delete();
      ret_q.delete();
    end else if (seen_reset) begin
      if (acc_valid) begin
        if (issue_q.size() == 0) begin
          chk_fail($sformatf("%m: bank access without a request"));
        end else if (int'(acc_bank) != issue_q[0].bank || int'(acc_addr) != issue_q[0].addr
                     || acc_last != issue_q[0].last) begin
          chk_fail($sformatf(
                   "%m: access bank %0d address %0d last %0b, expected %0d %0d %0b",
                   acc_bank,
                   acc_addr,
                   acc_last,
                   issue_q[0].bank,
                   issue_q[0].addr,
                   issue_q[0].last
                   ));
        end
      end
      if (acc_gnt && issue_q.size() != 0) void'(issue_q.pop_front());
      if (rdat_valid && rdat_ready) begin
        if (ret_q.size() == 0) begin
          chk_fail($sformatf("%m: read data without a request"));
        end else begin
          if (rdat_last != ret_q[0]) begin
            chk_fail($sformatf("%m: rdat_last %0b, expected %0b", rdat_last, ret_q[0]));
          end
          void'(ret_q.pop_front());
        end
      end
      if (rreq_valid && rreq_ready) begin
        for (int k = 0; k <= int'(rreq_len); k++) begin
          acc_t e;
          int   w;
          w = int'(rreq_word) + k;
          e.bank = (int'(rreq_slot) + w) % (1 << BKW);
          e.addr = int'(rreq_slot) * WPB + w / (1 << BKW);
          e.last = (k == int'(rreq_len));
          issue_q.push_back(e);
          ret_q.push_back(e.last);
        end
      end
    end
  end

  a_rreq_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rreq_valid && !rreq_ready |=> rreq_valid && $stable(
      {rreq_slot, rreq_word, rreq_len}
  ))
  else chk_fail($sformatf("%m: read request dropped or changed before rreq_ready"));

  a_rdat_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rdat_valid && !rdat_ready |=> rdat_valid && $stable(
      {rdat_data, rdat_last}
  ))
  else chk_fail($sformatf("%m: read data dropped or changed before rdat_ready"));

  a_rreq_range :
  assert property (@(posedge clk) disable iff (chk_off)
      rreq_valid |-> int'(rreq_word) + int'(rreq_len) < WPB * (1 << BKW))
  else chk_fail($sformatf("%m: request of words %0d + %0d outside the slot", rreq_word, rreq_len));

  a_ret_room :
  assert property (@(posedge clk) disable iff (chk_off) ret_valid |-> rp_ret_ready)
  else chk_fail($sformatf("%m: read return into a full return FIFO"));

  a_gnt_to_valid :
  assert property (@(posedge clk) disable iff (chk_off) acc_gnt |-> acc_valid)
  else chk_fail($sformatf("%m: grant without an access"));

  a_barrier :
  assert property (@(posedge clk) disable iff (chk_off) acc_valid |-> rp_clear)
  else chk_fail($sformatf("%m: access issued while the write barrier waits"));

endmodule

bind bnf_buf_rd_port bnf_buf_rd_port_chk #(
    .SLOT_W   (SLOT_W),
    .WORD_W   (WORD_W),
    .W        (W),
    .BKW      (BKW),
    .WPB      (WPB),
    .ADDR_W   (ADDR_W),
    .NWR      (NWR),
    .PW       (PW),
    .REQ_DEPTH(REQ_DEPTH),
    .RET_DEPTH(RET_DEPTH)
) u_bnf_buf_rd_port_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rreq_valid  (rreq_valid),
    .rreq_ready  (rreq_ready),
    .rreq_slot   (rreq_slot),
    .rreq_word   (rreq_word),
    .rreq_len    (rreq_len),
    .rdat_valid  (rdat_valid),
    .rdat_ready  (rdat_ready),
    .rdat_data   (rdat_data),
    .rdat_last   (rdat_last),
    .acc_valid   (acc_valid),
    .acc_bank    (acc_bank),
    .acc_addr    (acc_addr),
    .acc_last    (acc_last),
    .acc_gnt     (acc_gnt),
    .ret_valid   (ret_valid),
    .rp_ret_ready(rp_ret_ready),
    .rp_clear    (rp_clear)
);
