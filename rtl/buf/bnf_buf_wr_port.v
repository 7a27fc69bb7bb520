// bnf_buf_wr_port: write requester of one buffer agent.
//
// Function: takes the agent's write handshake (slot, word, data), computes the word's bank
//   (slot + word) mod BANKS and bank address slot * WPB + word / BANKS (a constant multiply and
//   a shift), and queues the access in a FIFO whose head is presented to the banks. A grant pops
//   the head. The FIFO occupancy and the pops feed the buffer's write-ordering barriers.
// Handshakes: wr_ready = FIFO not full; writes are granted in order.
// Latency: a write accepted in cycle t can be granted from t+1 and is in the RAM at the end of
//   the cycle after its grant.
`include "bnf_assert.vh"
module bnf_buf_wr_port #(
    parameter integer SLOT_W = 7,
    parameter integer WORD_W = 8,
    parameter integer W      = 128,
    parameter integer BKW    = 2,
    parameter integer WPB    = 36,
    parameter integer ADDR_W = 13,
    parameter integer DEPTH  = 4
) (
    // clock and reset
    input  wire                   clk,
    input  wire                   rst_n,
    // agent write handshake
    input  wire                   wr_valid,
    output wire                   wr_ready,
    input  wire [     SLOT_W-1:0] wr_slot,
    input  wire [     WORD_W-1:0] wr_word,
    input  wire [          W-1:0] wr_data,
    // bank access request of the FIFO head
    output wire                   acc_valid,
    output wire [        BKW-1:0] acc_bank,
    output wire [     ADDR_W-1:0] acc_addr,
    output wire [          W-1:0] acc_data,
    input  wire                   acc_gnt,
    // occupancy for the write-ordering barriers
    output wire [$clog2(DEPTH):0] pend
);
  localparam integer EW = BKW + ADDR_W + W;
  localparam [ADDR_W-1:0] WPB_C = WPB[ADDR_W-1:0];
  `BNF_ELAB_CHECK(g_chk_depth, DEPTH >= 2)
  `BNF_ELAB_CHECK(g_chk_addr_w, ADDR_W >= SLOT_W && ADDR_W >= WORD_W)

  wire [ADDR_W-1:0] wp_slot_base;
  wire [ADDR_W-1:0] wp_word_off;
  wire [ADDR_W-1:0] wp_addr;
  wire [   BKW-1:0] wp_bank;
  wire [    EW-1:0] wp_entry;
  wire [    EW-1:0] wp_head;
  wire [ADDR_W-1:0] wp_slot_ext;
  wire [WORD_W-1:0] wp_word_hi;

  // Bank address: slot * WPB is a constant multiply (shifts and adds).
  assign wp_slot_ext  = {{(ADDR_W - SLOT_W) {1'b0}}, wr_slot};
  assign wp_slot_base = wp_slot_ext * WPB_C;
  assign wp_word_hi   = wr_word >> BKW;
  assign wp_word_off  = {{(ADDR_W - WORD_W) {1'b0}}, wp_word_hi};
  assign wp_addr      = wp_slot_base + wp_word_off;
  assign wp_bank      = wr_slot[BKW-1:0] + wr_word[BKW-1:0];
  assign wp_entry     = {wp_bank, wp_addr, wr_data};

  bnf_fifo_sync #(
      .WIDTH(EW),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wp_entry),
      .rd_valid(acc_valid),
      .rd_ready(acc_gnt),
      .rd_data (wp_head),
      .count   (pend)
  );

  assign acc_bank = wp_head[EW-1-:BKW];
  assign acc_addr = wp_head[W+:ADDR_W];
  assign acc_data = wp_head[W-1:0];

endmodule
