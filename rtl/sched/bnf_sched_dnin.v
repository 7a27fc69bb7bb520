// bnf_sched_dnin: the die scheduler's done input stage (the Die scheduler page, "Pipeline and
// timing", done input stage).
//
// Function: one two-word FIFO (bnf_fifo_sync) per channel takes the sequencer's done reports
//   (ce, kind, tag2, mp, status, data, offline, susp_done) and presents them, in order, to the
//   multi-plane done split and the done arbiter, so that no path runs from a cs_done_* input
//   port into the scheduler's entry, count or report registers.
// Latency: a done accepted at the port in cycle t is presented to the arbiter in cycle t + 1.
// Handshakes: cs_done valid/ready per channel, ready = the channel's FIFO not full (a flop, not
//   a function of cs_done_valid or of the arbiter's grant); dbuf valid/ready per channel to the
//   done split, valid = the FIFO not empty (a flop). Two words keep one done per channel per
//   cycle while the arbiter takes one per cycle: a word is written while the other is read.
`include "bnf_assert.vh"

module bnf_sched_dnin #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64
) (
    // clock and reset
    input  wire                                                            clk,
    input  wire                                                            rst_n,
    // dones from the channel sequencers
    input  wire [                                              NUM_CH-1:0] cs_done_valid,
    output wire [                                              NUM_CH-1:0] cs_done_ready,
    input  wire [NUM_CH*((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] cs_done_ce,
    input  wire [                                            NUM_CH*4-1:0] cs_done_kind,
    input  wire [                             NUM_CH*$clog2(NUM_TAGS)-1:0] cs_done_tag2,
    input  wire [                                              NUM_CH-1:0] cs_done_mp,
    input  wire [                                            NUM_CH*8-1:0] cs_done_status,
    input  wire [                                           NUM_CH*32-1:0] cs_done_data,
    input  wire [                                              NUM_CH-1:0] cs_done_offline,
    input  wire [                                              NUM_CH-1:0] cs_done_susp_done,
    // buffered dones to the multi-plane done split and the done arbiter
    output wire [                                              NUM_CH-1:0] dbuf_valid,
    input  wire [                                              NUM_CH-1:0] dbuf_ready,
    output wire [NUM_CH*((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] dbuf_ce,
    output wire [                                            NUM_CH*4-1:0] dbuf_kind,
    output wire [                             NUM_CH*$clog2(NUM_TAGS)-1:0] dbuf_tag2,
    output wire [                                              NUM_CH-1:0] dbuf_mp,
    output wire [                                            NUM_CH*8-1:0] dbuf_status,
    output wire [                                           NUM_CH*32-1:0] dbuf_data,
    output wire [                                              NUM_CH-1:0] dbuf_offline,
    output wire [                                              NUM_CH-1:0] dbuf_susp_done
);

  localparam integer CEW = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DEPTH = 2;
  // One FIFO word: {ce, kind, tag2, mp, status, data, offline, susp_done}
  localparam integer W_SDN = 0;
  localparam integer W_OFF = 1;
  localparam integer W_DATA = 2;
  localparam integer W_STAT = W_DATA + 32;
  localparam integer W_MP = W_STAT + 8;
  localparam integer W_TAG2 = W_MP + 1;
  localparam integer W_KIND = W_TAG2 + TAG_W;
  localparam integer W_CE = W_KIND + 4;
  localparam integer WORD_W = W_CE + CEW;

  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 1)
  `BNF_ELAB_CHECK(g_chk_dies, DIES_PER_CH >= 1)
  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 2)

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_ch
      wire [WORD_W-1:0] wr_word;
      wire [WORD_W-1:0] rd_word;
      wire [$clog2(DEPTH):0] count;

      assign wr_word[W_CE+:CEW] = cs_done_ce[gc*CEW+:CEW];
      assign wr_word[W_KIND+:4] = cs_done_kind[gc*4+:4];
      assign wr_word[W_TAG2+:TAG_W] = cs_done_tag2[gc*TAG_W+:TAG_W];
      assign wr_word[W_MP] = cs_done_mp[gc];
      assign wr_word[W_STAT+:8] = cs_done_status[gc*8+:8];
      assign wr_word[W_DATA+:32] = cs_done_data[gc*32+:32];
      assign wr_word[W_OFF] = cs_done_offline[gc];
      assign wr_word[W_SDN] = cs_done_susp_done[gc];

      bnf_fifo_sync #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk     (clk),
          .rst_n   (rst_n),
          .wr_valid(cs_done_valid[gc]),
          .wr_ready(cs_done_ready[gc]),
          .wr_data (wr_word),
          .rd_valid(dbuf_valid[gc]),
          .rd_ready(dbuf_ready[gc]),
          .rd_data (rd_word),
          .count   (count)
      );

      assign dbuf_ce[gc*CEW+:CEW] = rd_word[W_CE+:CEW];
      assign dbuf_kind[gc*4+:4] = rd_word[W_KIND+:4];
      assign dbuf_tag2[gc*TAG_W+:TAG_W] = rd_word[W_TAG2+:TAG_W];
      assign dbuf_mp[gc] = rd_word[W_MP];
      assign dbuf_status[gc*8+:8] = rd_word[W_STAT+:8];
      assign dbuf_data[gc*32+:32] = rd_word[W_DATA+:32];
      assign dbuf_offline[gc] = rd_word[W_OFF];
      assign dbuf_susp_done[gc] = rd_word[W_SDN];

      // The occupancy is for the bound checkers; valid and ready come from the FIFO's flags.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ok = &{1'b0, count};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
