// bnf_buf_rd_port: read requester of one buffer agent.
//
// Function: read requests (slot, first word, len) wait in a 2-entry FIFO; the head becomes the
//   active request, which issues its len + 1 words one per grant, in order, each to bank
//   (slot + word) mod BANKS at address slot * WPB + word / BANKS. The bank read data comes back
//   with a fixed latency into a return FIFO whose head is the agent's rdat.
// Ordering: when a request becomes active it loads a write barrier (bnf_buf_barrier) and issues
//   only once every write queued in any write FIFO at that moment has been granted.
// Flow control: a credit counter with one credit per return FIFO entry; a word is offered to
//   the banks only with a credit, taken at the grant and returned when the agent pops the word,
//   so the return FIFO never overflows and a stalled agent stops its own bank reads.
// Handshakes: rreq_ready = request FIFO not full; rdat_valid = return FIFO not empty.
// Latency: request to first word 4 cycles without conflicts; one word per cycle after that.
`include "bnf_assert.vh"
module bnf_buf_rd_port #(
    parameter integer SLOT_W    = 7,
    parameter integer WORD_W    = 8,
    parameter integer W         = 128,
    parameter integer BKW       = 2,
    parameter integer WPB       = 36,
    parameter integer ADDR_W    = 13,
    parameter integer NWR       = 13,
    parameter integer PW        = 3,
    parameter integer REQ_DEPTH = 2,
    parameter integer RET_DEPTH = 4
) (
    // clock and reset
    input  wire              clk,
    input  wire              rst_n,
    // agent read request
    input  wire              rreq_valid,
    output wire              rreq_ready,
    input  wire [SLOT_W-1:0] rreq_slot,
    input  wire [WORD_W-1:0] rreq_word,
    input  wire [WORD_W-1:0] rreq_len,
    // agent read data
    output wire              rdat_valid,
    input  wire              rdat_ready,
    output wire [     W-1:0] rdat_data,
    output wire              rdat_last,
    // bank access request of the active word
    output wire              acc_valid,
    output wire [   BKW-1:0] acc_bank,
    output wire [ADDR_W-1:0] acc_addr,
    output wire              acc_last,
    input  wire              acc_gnt,
    // bank read data for this requester
    input  wire              ret_valid,
    input  wire [     W-1:0] ret_data,
    input  wire              ret_last,
    // write FIFO occupancies and pops, for the barrier
    input  wire [NWR*PW-1:0] wr_pend,
    input  wire [   NWR-1:0] wr_pop
);
  localparam integer QW = SLOT_W + 2 * WORD_W;
  localparam [ADDR_W-1:0] WPB_C = WPB[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ADDR_ONE = 1;
  localparam [BKW-1:0] BANK_ONE = 1;
  localparam [BKW-1:0] BANK_LAST = {BKW{1'b1}};
  localparam [WORD_W-1:0] REM_ONE = 1;
  `BNF_ELAB_CHECK(g_chk_depth, REQ_DEPTH >= 2 && RET_DEPTH >= 2)
  `BNF_ELAB_CHECK(g_chk_addr_w, ADDR_W >= SLOT_W && ADDR_W >= WORD_W)

  // Request FIFO
  wire [                 QW-1:0] rp_req_in;
  wire [                 QW-1:0] rp_req_head;
  wire                           rp_req_valid;
  wire                           rp_req_pop;
  wire [    $clog2(REQ_DEPTH):0] rp_req_count;
  wire [             SLOT_W-1:0] rp_head_slot;
  wire [             WORD_W-1:0] rp_head_word;
  wire [             WORD_W-1:0] rp_head_len;
  wire [             ADDR_W-1:0] rp_head_addr;
  wire [                BKW-1:0] rp_head_bank;
  wire [             WORD_W-1:0] rp_head_word_hi;
  // Active request
  reg                            rp_act_q;
  reg  [                BKW-1:0] rp_bank_q;
  reg  [             ADDR_W-1:0] rp_addr_q;
  reg  [             WORD_W-1:0] rp_rem_q;
  reg  [                BKW-1:0] rp_wlo_q;
  reg                            rp_act_nxt;
  wire                           rp_done;
  wire                           rp_load;
  wire                           rp_step;
  wire                           rp_clear;
  // Credits and return FIFO
  wire                           rp_credit;
  wire [$clog2(RET_DEPTH+1)-1:0] rp_credit_count;
  wire                           rp_pop;
  wire                           rp_ret_ready;
  wire [                    W:0] rp_ret_head;
  wire [    $clog2(RET_DEPTH):0] rp_ret_count;

  assign rp_req_in = {rreq_slot, rreq_word, rreq_len};

  bnf_fifo_sync #(
      .WIDTH(QW),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rreq_valid),
      .wr_ready(rreq_ready),
      .wr_data (rp_req_in),
      .rd_valid(rp_req_valid),
      .rd_ready(rp_req_pop),
      .rd_data (rp_req_head),
      .count   (rp_req_count)
  );

  // Head request decoded to its first bank and bank address.
  assign rp_head_slot = rp_req_head[QW-1-:SLOT_W];
  assign rp_head_word = rp_req_head[WORD_W+:WORD_W];
  assign rp_head_len = rp_req_head[WORD_W-1:0];
  assign rp_head_word_hi = rp_head_word >> BKW;
  assign rp_head_addr    = {{(ADDR_W - SLOT_W) {1'b0}}, rp_head_slot} * WPB_C
      + {{(ADDR_W - WORD_W) {1'b0}}, rp_head_word_hi};
  assign rp_head_bank = rp_head_slot[BKW-1:0] + rp_head_word[BKW-1:0];

  // The active request finishes with the grant of its last word; the next one is loaded in the
  // same cycle so that back-to-back requests stream without a gap.
  assign rp_done = acc_gnt && (rp_rem_q == {WORD_W{1'b0}});
  assign rp_load = rp_req_valid && (!rp_act_q || rp_done);
  assign rp_step = acc_gnt && !rp_done;
  assign rp_req_pop = rp_load;

  always @* begin
    if (rp_load) begin
      rp_act_nxt = 1'b1;
    end else if (rp_done) begin
      rp_act_nxt = 1'b0;
    end else begin
      rp_act_nxt = rp_act_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_act_q <= 1'b0;
    end else begin
      rp_act_q <= rp_act_nxt;
    end
  end

  // Active word: bank and bank address advance with each grant; the bank address steps when the
  // word index crosses a multiple of BANKS.
  always @(posedge clk) begin
    if (rp_load) begin
      rp_bank_q <= rp_head_bank;
      rp_addr_q <= rp_head_addr;
      rp_rem_q  <= rp_head_len;
      rp_wlo_q  <= rp_head_word[BKW-1:0];
    end else if (rp_step) begin
      rp_bank_q <= rp_bank_q + BANK_ONE;
      rp_addr_q <= rp_addr_q + ((rp_wlo_q == BANK_LAST) ? ADDR_ONE : {ADDR_W{1'b0}});
      rp_rem_q  <= rp_rem_q - REM_ONE;
      rp_wlo_q  <= rp_wlo_q + BANK_ONE;
    end
  end

  bnf_buf_barrier #(
      .NWR(NWR),
      .PW (PW)
  ) u_barrier (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (rp_load),
      .wr_pend(wr_pend),
      .wr_pop (wr_pop),
      .clear  (rp_clear)
  );

  assign rp_pop = rdat_valid && rdat_ready;

  bnf_credit_cnt #(
      .MAX (RET_DEPTH),
      .INIT(RET_DEPTH)
  ) u_credit (
      .clk  (clk),
      .rst_n(rst_n),
      .take (acc_gnt),
      .give (rp_pop),
      .count(rp_credit_count),
      .avail(rp_credit)
  );

  assign acc_valid = rp_act_q && rp_clear && rp_credit;
  assign acc_bank  = rp_bank_q;
  assign acc_addr  = rp_addr_q;
  assign acc_last  = (rp_rem_q == {WORD_W{1'b0}});

  bnf_fifo_sync #(
      .WIDTH(W + 1),
      .DEPTH(RET_DEPTH)
  ) u_ret_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ret_valid),
      .wr_ready(rp_ret_ready),
      .wr_data ({ret_last, ret_data}),
      .rd_valid(rdat_valid),
      .rd_ready(rdat_ready),
      .rd_data (rp_ret_head),
      .count   (rp_ret_count)
  );

  assign rdat_last = rp_ret_head[W];

  // Status outputs of the FIFOs and the credit counter that only the checker uses.
  wire rp_unused;
  assign rp_unused = ^{rp_req_count, rp_credit_count, rp_ret_ready, rp_ret_count};
  assign rdat_data = rp_ret_head[W-1:0];

endmodule
