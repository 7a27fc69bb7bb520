// bnf_xor_rb_ctx: rebuild context of the XOR rebuild engine (the Cross-die XOR parity page).
//
// Function: up to 8 sectors of IW information words of W bits in two banks of one-port SRAM
//   (bnf_ram_1p), word w of sector i in bank w[0] at address i * IW / 2 + w / 2. Accumulate: a
//   pulse (da_*) at cycle t reads the word from its bank (no read while the sector is empty)
//   and at t + 1 writes data ^ rdata (or data) back; consecutive words alternate banks, so one
//   word per cycle is sustained. A sector turns non-empty with its last word's pulse (so the
//   next member's word 0 in the following cycle is XORed, not written); clr makes every
//   sector empty (reset flops, no RAM pass). Readout: one request (sector, first word, count
//   minus one) at a time, the words in order into a 4-entry FIFO (zeros for an empty sector),
//   the CRC field of word IW - 1 XORed with K0 when ko_en is set, rd_last on the request's last.
// Hazard: a sector cut short at an even word followed at once by a new sector's word 0 (only
//   when member reads are aborted) meets the pending write in one bank: the read wins and the
//   write is dropped (the rebuild is aborted, its data is never used). Readout reads only in
//   cycles without an accumulate access (the engine never overlaps the two).
// Latency: accumulate 2 cycles; readout word in the FIFO 2 cycles after its read.
// Handshakes: da_* pulse, always accepted; rq_* and rd_* valid/ready.
`include "bnf_assert.vh"

module bnf_xor_rb_ctx #(
    parameter integer AXI_DW = 128,
    parameter integer Z_MAX  = 128,
    parameter integer BC_MAX = 144
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // every sector empty (start of a rebuild) and the K0 correction of the readout
    input  wire                                   clr,
    input  wire                                   ko_en,
    // accumulate pulse
    input  wire                                   da_valid,
    input  wire [                            2:0] da_sec,
    input  wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] da_word,
    input  wire [                     AXI_DW-1:0] da_data,
    // readout request
    input  wire                                   rq_valid,
    output wire                                   rq_ready,
    input  wire [                            2:0] rq_sec,
    input  wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] rq_word,
    input  wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] rq_len,
    // readout words
    output wire                                   rd_valid,
    input  wire                                   rd_ready,
    output wire [                     AXI_DW-1:0] rd_data,
    output wire                                   rd_last
);

  // The shared encodings are included whole; this module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam integer W = AXI_DW;
  localparam integer NBY = W / 8;
  localparam integer WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam integer IW = SECTOR_INFO_BYTES / NBY;
  localparam integer HIW = IW / 2;
  localparam integer BANK_DEPTH = 8 * HIW;
  localparam integer BA_W = $clog2(BANK_DEPTH);
  localparam integer CRC_OFF = SECTOR_CRC_BYTES % NBY;
  localparam [WORD_W-1:0] WORD_LAST = IW[WORD_W-1:0] - 1'b1;
  localparam [31:0] K0 = 32'h3DA5_E25C;
  localparam [BA_W-1:0] HIW_A = HIW[BA_W-1:0];

  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_iw, (IW % 2) == 0 && IW <= BC_MAX * Z_MAX / AXI_DW)
  `BNF_ELAB_CHECK(g_chk_crc_off, CRC_OFF + 4 == NBY)

  // Sector base address in a bank: i * IW / 2, a constant multiply (shifts and adds).
  // (word bit 0 selects the bank, not the address)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [BA_W-1:0] f_addr(input [2:0] sec, input [WORD_W-1:0] word);
    begin
      f_addr = ({{(BA_W - 3) {1'b0}}, sec} * HIW_A) + {{(BA_W - WORD_W + 1) {1'b0}}, word[WORD_W-1:1]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [       7:0] cx_empty_q;
  // Accumulate stage 1 (the write of the word read in the previous cycle)
  reg               a1_valid_q;
  reg               a1_bank_q;
  reg  [  BA_W-1:0] a1_addr_q;
  reg  [     W-1:0] a1_data_q;
  reg               a1_empty_q;
  // Readout
  reg               ro_busy_q;
  reg  [       2:0] ro_sec_q;
  reg  [WORD_W-1:0] ro_word_q;
  reg  [WORD_W-1:0] ro_left_q;
  wire              ro_issue;
  reg               r1_valid_q;
  reg               r1_bank_q;
  reg               r1_last_q;
  reg               r1_crc_q;
  reg               r1_empty_q;
  wire [       2:0] rf_count;
  wire              rf_wr_ready;
  wire [     W-1:0] r1_data;
  // Banks
  reg  [       1:0] bk_en;
  reg  [       1:0] bk_we;
  reg  [  BA_W-1:0] bk_addr     [0:1];
  reg  [     W-1:0] bk_wdata    [0:1];
  wire [     W-1:0] bk_rdata    [0:1];

  // ---------------------------------------------------------------- accumulate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= da_valid;
    end
  end

  always @(posedge clk) begin
    if (da_valid) begin
      a1_bank_q  <= da_word[0];
      a1_addr_q  <= f_addr(da_sec, da_word);
      a1_data_q  <= da_data;
      a1_empty_q <= cx_empty_q[da_sec];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_empty_q <= 8'hFF;
    end else if (clr) begin
      cx_empty_q <= 8'hFF;
    end else if (da_valid && (da_word == WORD_LAST)) begin
      // at the last word's read stage, so that a next sector's word 0 in the following cycle
      // (another member's) already reads and XORs
      cx_empty_q[da_sec] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- readout
  assign rq_ready = !ro_busy_q;
  // Room: the FIFO's count plus the word in the read stage stays within its depth.
  assign ro_issue = ro_busy_q && !da_valid && !a1_valid_q &&
      (({1'b0, rf_count} + {3'd0, r1_valid_q}) < 4'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_busy_q  <= 1'b0;
      r1_valid_q <= 1'b0;
    end else begin
      if (rq_valid && rq_ready) begin
        ro_busy_q <= 1'b1;
      end else if (ro_issue && (ro_left_q == {WORD_W{1'b0}})) begin
        ro_busy_q <= 1'b0;
      end
      r1_valid_q <= ro_issue;
    end
  end

  always @(posedge clk) begin
    if (rq_valid && rq_ready) begin
      ro_sec_q  <= rq_sec;
      ro_word_q <= rq_word;
      ro_left_q <= rq_len;
    end else if (ro_issue) begin
      ro_word_q <= ro_word_q + 1'b1;
      ro_left_q <= ro_left_q - 1'b1;
    end
    if (ro_issue) begin
      r1_bank_q  <= ro_word_q[0];
      r1_last_q  <= (ro_left_q == {WORD_W{1'b0}});
      r1_crc_q   <= (ro_word_q == WORD_LAST) && ko_en;
      r1_empty_q <= cx_empty_q[ro_sec_q];
    end
  end

  assign r1_data = r1_empty_q ? {W{1'b0}} : bk_rdata[r1_bank_q];

  // The FIFO's room is kept by ro_issue; wr_ready is only checked by its checker.
  wire [W:0] rf_rd_data;
  bnf_fifo_sync #(
      .WIDTH(W + 1),
      .DEPTH(4)
  ) u_rd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(r1_valid_q),
      .wr_ready(rf_wr_ready),
      .wr_data({
        r1_last_q, r1_crc_q ? (r1_data ^ ({{(W - 32) {1'b0}}, K0} << (CRC_OFF * 8))) : r1_data
      }),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data(rf_rd_data),
      .count(rf_count)
  );

  assign rd_data = rf_rd_data[W-1:0];
  assign rd_last = rf_rd_data[W];

  // ---------------------------------------------------------------- banks
  integer b;
  always @* begin
    for (b = 0; b < 2; b = b + 1) begin
      bk_en[b]    = 1'b0;
      bk_we[b]    = 1'b0;
      bk_addr[b]  = a1_addr_q;
      bk_wdata[b] = a1_empty_q ? a1_data_q : (a1_data_q ^ bk_rdata[b]);
      if (da_valid && !cx_empty_q[da_sec] && (da_word[0] == b[0])) begin
        bk_en[b]   = 1'b1;
        bk_addr[b] = f_addr(da_sec, da_word);
      end else if (a1_valid_q && (a1_bank_q == b[0])) begin
        bk_en[b] = 1'b1;
        bk_we[b] = 1'b1;
      end else if (ro_issue && (ro_word_q[0] == b[0])) begin
        bk_en[b]   = 1'b1;
        bk_addr[b] = f_addr(ro_sec_q, ro_word_q);
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_bank
      bnf_ram_1p #(
          .WIDTH(W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (bk_en[g]),
          .we   (bk_we[g]),
          .addr (bk_addr[g]),
          .wdata(bk_wdata[g]),
          .rdata(bk_rdata[g])
      );
    end
  endgenerate

  wire ctx_unused;
  assign ctx_unused = ^{rf_wr_ready};

endmodule
