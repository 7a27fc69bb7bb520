// bnf_dma_h2s_bch: outer BCH parity of the DMA's host-to-slot path.
//
// Function: feeds every word that the write stage writes (after the CRC insertion) to the BCH
//   encoder with its record's strength t. For t > 0 the write of the CRC word records the
//   sector (slot, record, sector index); the parity word then goes to slot word
//   SECTOR_INFO_BYTES / (W/8), followed by zero padding words up to word
//   SECTOR_BCH_INFO_BYTES / (W/8) - 1, and the last of these writes pushes the sector's LDPC
//   encoder job (pw_push). For t = 0 nothing is recorded and the parity word is discarded.
// Ordering: the parity writes take the buffer port before the write stage (pw_valid); a word
//   offered on the port stays until taken, since the caller keeps the source of a write that
//   is waiting (see bnf_dma_h2s). The CRC word of the next BCH sector waits (pr_busy) until the
//   recorded sector's writes are done.
// Handshakes: pw_valid / pw_ready (the buffer's dh_wr_ready while this source is selected);
//   the last write also needs ef_ready (room in the encoder job FIFO).
// Latency: the parity write is offered 4 + 3 (T_MAX - t) cycles after the CRC word's write.
`include "bnf_assert.vh"
module bnf_dma_h2s_bch #(
    parameter integer AXI_DW    = 128,
    parameter integer T_MAX     = 8,
    parameter integer WORD_W    = 8,
    parameter integer BUF_SLOTS = 128
) (
    // clock and reset
    input  wire                         clk,
    input  wire                         rst_n,
    // words written by the write stage
    input  wire                         ws_fire,
    input  wire [           WORD_W-1:0] ws_word,
    input  wire [           AXI_DW-1:0] ws_data,
    input  wire [                  3:0] ws_t,
    input  wire                         ws_last,
    input  wire [$clog2(BUF_SLOTS)-1:0] ws_slot,
    input  wire                         ws_rec,
    input  wire [                  2:0] ws_sec,
    // a recorded sector's parity writes are pending (its CRC word was written)
    output wire                         pr_busy,
    output wire                         pr_rec,
    // parity and padding writes
    output wire                         pw_valid,
    input  wire                         pw_ready,
    output wire [$clog2(BUF_SLOTS)-1:0] pw_slot,
    output wire [           WORD_W-1:0] pw_word,
    output wire [           AXI_DW-1:0] pw_data,
    // encoder job of the recorded sector, pushed with its last write
    input  wire                         ef_ready,
    output wire                         pw_push,
    output wire [                  2:0] pw_sec
);
  // The shared encodings are included whole; this module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam integer W = AXI_DW;
  localparam integer NBY = W / 8;
  localparam integer T_W = $clog2(T_MAX + 1);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer K_BITS = 8 * SECTOR_INFO_BYTES;
  localparam [31:0] PAR_WORD32 = SECTOR_INFO_BYTES / NBY;
  localparam [31:0] END_WORD32 = SECTOR_BCH_INFO_BYTES / NBY - 1;
  localparam [WORD_W-1:0] PAR_WORD = PAR_WORD32[WORD_W-1:0];
  localparam [WORD_W-1:0] END_WORD = END_WORD32[WORD_W-1:0];
  `BNF_ELAB_CHECK(g_chk_dw, W == 64 || W == 128)
  `BNF_ELAB_CHECK(g_chk_t, T_MAX >= 2 && T_MAX <= 8 && 15 * T_MAX <= W)
  `BNF_ELAB_CHECK(g_chk_words, (SECTOR_BCH_INFO_BYTES % NBY) == 0 && END_WORD32 < (1 << WORD_W))

  // ---------------------------------------------------------------- declarations
  wire              be_par_valid;
  wire              be_par_ready;
  wire [     W-1:0] be_par_data;
  wire [   T_W-1:0] be_par_t;
  wire              be_par_take;
  reg               pr_valid_q;
  reg               pr_have_q;
  reg  [SLOT_W-1:0] pr_slot_q;
  reg               pr_rec_q;
  reg  [       2:0] pr_sec_q;
  reg  [WORD_W-1:0] pr_word_q;
  reg  [     W-1:0] pr_data_q;
  wire              pr_record;
  wire              pr_last;
  wire              pw_fire;

  // ---------------------------------------------------------------- encoder
  bnf_bch_enc #(
      .AXI_DW(W),
      .T_MAX (T_MAX),
      .K_BITS(K_BITS),
      .WORD_W(WORD_W)
  ) u_bch_enc (
      .clk          (clk),
      .rst_n        (rst_n),
      .enc_in_valid (ws_fire),
      .enc_in_word  (ws_word),
      .enc_in_data  (ws_data),
      .enc_in_t     (ws_t[T_W-1:0]),
      .enc_par_valid(be_par_valid),
      .enc_par_ready(be_par_ready),
      .enc_par_data (be_par_data),
      .enc_par_t    (be_par_t)
  );

  // A parity of t = 0 is discarded; one of t > 0 belongs to the recorded sector, whose writes
  // cannot have started (they start with this parity).
  assign be_par_take = be_par_valid && (be_par_t != {T_W{1'b0}}) && pr_valid_q && !pr_have_q;
  assign be_par_ready = (be_par_t == {T_W{1'b0}}) || (pr_valid_q && !pr_have_q);

  // ---------------------------------------------------------------- recorded sector
  assign pr_record = ws_fire && ws_last && (ws_t != 4'd0);
  assign pr_last = (pr_word_q == END_WORD);
  assign pw_valid = pr_valid_q && pr_have_q && (!pr_last || ef_ready);
  assign pw_fire = pw_valid && pw_ready;
  assign pw_push = pw_fire && pr_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_valid_q <= 1'b0;
      pr_have_q  <= 1'b0;
    end else begin
      if (pr_record) begin
        pr_valid_q <= 1'b1;
      end else if (pw_push) begin
        pr_valid_q <= 1'b0;
      end
      if (be_par_take) begin
        pr_have_q <= 1'b1;
      end else if (pw_push) begin
        pr_have_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pr_record) begin
      pr_slot_q <= ws_slot;
      pr_rec_q  <= ws_rec;
      pr_sec_q  <= ws_sec;
    end
  end

  // The parity word first, then zero padding words up to END_WORD.
  always @(posedge clk) begin
    if (be_par_take) begin
      pr_word_q <= PAR_WORD;
      pr_data_q <= be_par_data;
    end else if (pw_fire) begin
      pr_word_q <= pr_word_q + {{(WORD_W - 1) {1'b0}}, 1'b1};
      pr_data_q <= {W{1'b0}};
    end
  end

  assign pr_busy = pr_valid_q;
  assign pr_rec  = pr_rec_q;
  assign pw_slot = pr_slot_q;
  assign pw_word = pr_word_q;
  assign pw_data = pr_data_q;
  assign pw_sec  = pr_sec_q;

endmodule
