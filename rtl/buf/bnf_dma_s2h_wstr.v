// bnf_dma_s2h_wstr: W stream and CRC-32 check of the slot-to-host DMA.
//
// Function: a FIFO of burst descriptors (context, first slot word) pushed when the burst engine
//   issues a burst names each buffer word in order; the buffer's read data goes out as the AXI W
//   stream of that burst (wlast = the buffer's last word of the request), and the CRC-32 of
//   bytes 0..2075 of each sector is computed on the way and compared with bytes 2076..2079.
//   A burst of a rebuild member sector (wd_memb) sends its words to the rebuild context (da_*,
//   one pulse per word, always taken) instead of W and signals its end (wm_end); a burst of a
//   rebuilt sector (wd_rbo) takes its words from the rebuild context (xo_rdat) instead of the
//   buffer.
// Latency: W passes the buffer's read data through without a register; the CRC verdict
//   (ck_pend, ck_fail for context ck_ctx) comes the cycle after the last information word.
// Handshakes: wd push (valid only while wd_ready), ds_rdat and ds_w valid/ready joined: a word
//   moves when both the buffer has it and the W channel takes it, with a descriptor present.
`include "bnf_assert.vh"
module bnf_dma_s2h_wstr #(
    parameter integer AXI_DW = 128,
    parameter integer Z_MAX  = 128,
    parameter integer BC_MAX = 144,
    parameter integer CXW    = 3
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // burst descriptors from the burst engine
    input  wire                                   wd_push,
    output wire                                   wd_ready,
    input  wire [                        CXW-1:0] wd_ctx,
    input  wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] wd_word,
    input  wire                                   wd_memb,
    input  wire                                   wd_rbo,
    input  wire [                            2:0] wd_sec,
    // buffer read data
    input  wire                                   ds_rdat_valid,
    output wire                                   ds_rdat_ready,
    input  wire [                     AXI_DW-1:0] ds_rdat_data,
    input  wire                                   ds_rdat_last,
    // rebuild context read data (rebuilt sectors)
    input  wire                                   xo_rdat_valid,
    output wire                                   xo_rdat_ready,
    input  wire [                     AXI_DW-1:0] xo_rdat_data,
    input  wire                                   xo_rdat_last,
    // member words to the rebuild context, end of a member burst
    output wire                                   da_valid,
    output wire [                            2:0] da_sec,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] da_word,
    output wire [                     AXI_DW-1:0] da_data,
    output wire                                   wm_end,
    output wire [                        CXW-1:0] wm_ctx,
    // AXI write data
    output wire                                   ds_w_valid,
    input  wire                                   ds_w_ready,
    output wire [                     AXI_DW-1:0] ds_w_data,
    output wire [                   AXI_DW/8-1:0] ds_w_strb,
    output wire                                   ds_w_last,
    // CRC verdict of a sector
    output wire                                   ck_pend,
    output wire [                        CXW-1:0] ck_ctx,
    output wire                                   ck_fail
);
  // The shared encodings are included whole; this module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam integer W = AXI_DW;
  localparam integer NBY = W / 8;
  localparam integer WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam integer DATA_WORDS = SECTOR_DATA_BYTES / NBY;
  localparam integer META_BEATS = META_REC_BYTES / NBY;
  localparam integer INFO_WORDS = DATA_WORDS + META_BEATS;
  localparam integer CRC_OFF = SECTOR_CRC_BYTES % NBY;
  localparam integer WF_W = 5 + CXW + WORD_W;
  localparam [WORD_W-1:0] WORD_ONE = 1;
  localparam [WORD_W-1:0] WORD_LAST = INFO_WORDS[WORD_W-1:0] - WORD_ONE;
  localparam [$clog2(NBY):0] NB_FULL = NBY[$clog2(NBY):0];
  localparam [$clog2(NBY):0] NB_LAST = CRC_OFF[$clog2(NBY):0];
  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_crc_off, CRC_OFF + 4 == NBY)

  wire [  WF_W-1:0] wf_in;
  wire [  WF_W-1:0] wf_head;
  wire              wf_valid;
  wire [       2:0] wf_count;
  wire [   CXW-1:0] wf_ctx;
  wire              wf_memb;
  wire              wf_rbo;
  wire [       2:0] wf_sec;
  wire              sr_valid;
  wire [     W-1:0] sr_data;
  wire              sr_last;
  wire              sr_ready;
  wire [WORD_W-1:0] wf_word0;
  reg  [WORD_W-1:0] wf_beat_q;
  wire [WORD_W-1:0] wf_word;
  wire              w_fire;
  wire              w_end;
  wire [      31:0] ck_crc;
  reg               ck_pend_q;
  reg  [   CXW-1:0] ck_ctx_q;
  reg  [      31:0] ck_stored_q;

  // ---------------------------------------------------------------- burst descriptors
  assign wf_in = {wd_memb, wd_rbo, wd_sec, wd_ctx, wd_word};

  bnf_fifo_sync #(
      .WIDTH(WF_W),
      .DEPTH(4)
  ) u_w_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wd_push),
      .wr_ready(wd_ready),
      .wr_data (wf_in),
      .rd_valid(wf_valid),
      .rd_ready(w_end),
      .rd_data (wf_head),
      .count   (wf_count)
  );

  // ---------------------------------------------------------------- W stream
  assign wf_memb       = wf_head[WF_W-1];
  assign wf_rbo        = wf_head[WF_W-2];
  assign wf_sec        = wf_head[WF_W-3-:3];
  assign wf_ctx        = wf_head[CXW+WORD_W-1-:CXW];
  assign wf_word0      = wf_head[WORD_W-1:0];
  assign wf_word       = wf_word0 + wf_beat_q;
  // Source of the burst's words: the buffer, or the rebuild context for a rebuilt sector.
  assign sr_valid      = wf_valid && (wf_rbo ? xo_rdat_valid : ds_rdat_valid);
  assign sr_data       = wf_rbo ? xo_rdat_data : ds_rdat_data;
  assign sr_last       = wf_rbo ? xo_rdat_last : ds_rdat_last;
  // Sink: W, or the rebuild context (always ready) for a member sector.
  assign sr_ready      = wf_valid && (wf_memb || ds_w_ready);
  assign ds_w_valid    = sr_valid && !wf_memb;
  assign ds_w_data     = sr_data;
  assign ds_w_strb     = {(AXI_DW / 8) {1'b1}};
  assign ds_w_last     = sr_last;
  assign ds_rdat_ready = sr_ready && !wf_rbo;
  assign xo_rdat_ready = sr_ready && wf_rbo;
  assign w_fire        = sr_valid && sr_ready;
  assign w_end         = w_fire && sr_last;
  assign da_valid      = w_fire && wf_memb;
  assign da_sec        = wf_sec;
  assign da_word       = wf_word;
  assign da_data       = sr_data;
  assign wm_end        = w_end && wf_memb;
  assign wm_ctx        = wf_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wf_beat_q <= {WORD_W{1'b0}};
    end else if (w_end) begin
      wf_beat_q <= {WORD_W{1'b0}};
    end else if (w_fire) begin
      wf_beat_q <= wf_beat_q + WORD_ONE;
    end
  end

  // ---------------------------------------------------------------- CRC check
  bnf_crc32 #(
      .DW(W)
  ) u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .init  (w_fire && (wf_word == {WORD_W{1'b0}})),
      .en    (w_fire),
      .nbytes((wf_word == WORD_LAST) ? NB_LAST : NB_FULL),
      .data  (sr_data),
      .crc   (ck_crc)
  );

  // The CRC register is final the cycle after the last information word; the stored CRC is
  // captured from that word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_pend_q <= 1'b0;
    end else begin
      ck_pend_q <= w_fire && (wf_word == WORD_LAST);
    end
  end

  always @(posedge clk) begin
    if (w_fire && (wf_word == WORD_LAST)) begin
      ck_ctx_q    <= wf_ctx;
      ck_stored_q <= sr_data[CRC_OFF*8+:32];
    end
  end

  assign ck_pend = ck_pend_q;
  assign ck_ctx  = ck_ctx_q;
  assign ck_fail = ck_pend_q && (ck_crc != ck_stored_q);

  // FIFO status output that only the checker uses (the FIFO is sized never to fill).
  wire wd_unused;
  assign wd_unused = ^{wf_count};

endmodule
