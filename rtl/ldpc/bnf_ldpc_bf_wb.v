// bnf_ldpc_bf_wb: write-back of the decoded information part of the bit-flip decoder.
//
// Function: on start, reads the information columns 0 .. K_b - 1 from the hard-bit RAM, packs
//   them (bnf_ldpc_col_pack) and writes buffer words 0 .. K_b * Z / W - 1 of the slot. A
//   four-entry FIFO (bnf_fifo_sync) takes the RAM data: a read is issued only when the FIFO
//   has room for it and the read of the previous cycle, so a stalled write never loses data.
//   done is a pulse in the cycle after the last word's transfer.
// Latency: K_b + 4 cycles without stalls.
// Handshakes: wr (valid/ready, payload from the packer's flops).
`include "bnf_assert.vh"

module bnf_ldpc_bf_wb #(
    parameter integer Z_MAX  = 128,
    parameter integer BC_MAX = 144,
    parameter integer AXI_DW = 128
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // start (a pulse) with the code's size
    input  wire                                   start,
    input  wire [    $clog2($clog2(Z_MAX)+1)-1:0] start_z_log2,
    input  wire [           $clog2(BC_MAX+1)-1:0] start_k_b,
    output wire                                   busy,
    output wire                                   done,
    // hard-bit RAM read port
    output wire                                   hb_rd_en,
    output wire [             $clog2(BC_MAX)-1:0] hb_rd_addr,
    input  wire [                      Z_MAX-1:0] hb_rd_data,
    // buffer write (the slot is the caller's)
    output wire                                   wr_valid,
    input  wire                                   wr_ready,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] wr_word,
    output wire [                     AXI_DW-1:0] wr_data
);

  localparam integer LOG2_Z = $clog2(Z_MAX);
  localparam integer LOG2_W = $clog2(AXI_DW);
  localparam integer ZL_W = $clog2(LOG2_Z + 1);
  localparam integer COL_W = $clog2(BC_MAX);
  localparam integer NB_W = $clog2(BC_MAX + 1);
  localparam integer WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam integer FIFO_DEPTH = 4;
  localparam integer FC_W = $clog2(FIFO_DEPTH) + 1;

  `BNF_ELAB_CHECK(g_chk_word_w, WORD_W >= 1)

  reg              bw_active_q;
  reg  [ ZL_W-1:0] bw_zl_q;
  reg  [ NB_W-1:0] bw_kb_q;
  reg  [ NB_W-1:0] bw_rd_col_q;
  reg              bw_inflight_q;
  reg  [ NB_W-1:0] bw_words_left_q;
  wire [     31:0] bw_cpw_log2;
  wire [ NB_W-1:0] bw_words;
  wire             bw_fifo_wr_ready;
  wire             bw_fifo_rd_valid;
  wire             bw_fifo_rd_ready;
  wire [Z_MAX-1:0] bw_fifo_rd_data;
  wire [ FC_W-1:0] bw_fifo_count;
  wire             bw_wr_fire;

  assign bw_cpw_log2 = LOG2_W - {{(32 - ZL_W) {1'b0}}, start_z_log2};
  assign bw_words = start_k_b >> bw_cpw_log2;

  // A read is issued when the FIFO can hold it besides the one of the previous cycle.
  assign hb_rd_en    = bw_active_q && (bw_rd_col_q < bw_kb_q) &&
      (({{(32 - FC_W) {1'b0}}, bw_fifo_count} + {31'd0, bw_inflight_q}) < FIFO_DEPTH);
  assign hb_rd_addr = bw_rd_col_q[COL_W-1:0];
  assign bw_wr_fire = wr_valid && wr_ready;
  assign busy = bw_active_q;
  assign done = bw_active_q && (bw_words_left_q == {NB_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bw_active_q   <= 1'b0;
      bw_inflight_q <= 1'b0;
    end else begin
      if (start) begin
        bw_active_q <= 1'b1;
      end else if (done) begin
        bw_active_q <= 1'b0;
      end
      bw_inflight_q <= hb_rd_en;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      bw_zl_q         <= start_z_log2;
      bw_kb_q         <= start_k_b;
      bw_rd_col_q     <= {NB_W{1'b0}};
      bw_words_left_q <= bw_words;
    end else begin
      if (hb_rd_en) begin
        bw_rd_col_q <= bw_rd_col_q + {{(NB_W - 1) {1'b0}}, 1'b1};
      end
      if (bw_wr_fire) begin
        bw_words_left_q <= bw_words_left_q - {{(NB_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  bnf_fifo_sync #(
      .WIDTH(Z_MAX),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(bw_inflight_q),
      .wr_ready(bw_fifo_wr_ready),
      .wr_data (hb_rd_data),
      .rd_valid(bw_fifo_rd_valid),
      .rd_ready(bw_fifo_rd_ready),
      .rd_data (bw_fifo_rd_data),
      .count   (bw_fifo_count)
  );

  // A read is issued only with room for it (above), so the FIFO is never written full; the
  // checker asserts it.
  wire bw_fifo_wr_ready_unused;
  assign bw_fifo_wr_ready_unused = bw_fifo_wr_ready;

  bnf_ldpc_col_pack #(
      .Z_MAX (Z_MAX),
      .AXI_DW(AXI_DW),
      .WORD_W(WORD_W)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .z_log2   (bw_zl_q),
      .start    (start),
      .base_word({WORD_W{1'b0}}),
      .in_valid (bw_fifo_rd_valid),
      .in_ready (bw_fifo_rd_ready),
      .in_data  (bw_fifo_rd_data),
      .out_valid(wr_valid),
      .out_ready(wr_ready),
      .out_word (wr_word),
      .out_data (wr_data)
  );

endmodule
