// bnf_xor_store: stripe context store of the cross-die XOR parity engine.
//
// Function: XOR_CTX contexts of 8 sectors of IW information words each, in two banks of one-port
//   SRAM (word w of a sector in bank w mod 2). Accumulate: a word pulse (xa_*) is XORed into its
//   context word (written as is while the sector is empty); readout: one sector per request, its
//   words in order on xr_* (zeros for an empty sector), the sector marked empty when its request
//   is taken. A clear (xc_*) marks every sector of a context empty.
// Latency: accumulate, input register (cycle t), bank read (t + 1), write of data ^ rdata
//   (t + 2); readout, first word two cycles after the request is taken.
// Hazards: words of a sector arrive in order and a sector ends at an odd word, so an accumulate
//   write never meets the next accumulate read in its bank; the only collision (a sector cut
//   short at an even word, then a new sector at once) keeps the read, drops the write and reports
//   it on xa_drop_* (the dropped word is a failed member's). Readout reads use a bank only in a
//   cycle without an accumulate access to it, so the accumulate never waits.
// Handshakes: xa_* and xc_* are pulses (no ready); xr_req_* and xr_* valid/ready; xr_* is the
//   head of a 4-entry FIFO.
`include "bnf_assert.vh"

module bnf_xor_store #(
    parameter integer XOR_CTX = 4,
    parameter integer AXI_DW  = 128,
    parameter integer Z_MAX   = 128,
    parameter integer BC_MAX  = 144
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // accumulate pulse from the DMA write stage
    input  wire                                   xa_valid,
    input  wire [                            3:0] xa_ctx,
    input  wire [                            2:0] xa_sec,
    input  wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] xa_word,
    input  wire [                     AXI_DW-1:0] xa_data,
    // dropped accumulate write (pulse): its context is broken
    output wire                                   xa_drop_valid,
    output wire [                            3:0] xa_drop_ctx,
    // readout request (one sector) and readout words
    input  wire                                   xr_req_valid,
    output wire                                   xr_req_ready,
    input  wire [                            3:0] xr_req_ctx,
    input  wire [                            2:0] xr_req_sec,
    output wire                                   xr_valid,
    input  wire                                   xr_ready,
    output wire [                     AXI_DW-1:0] xr_data,
    output wire                                   xr_last,
    // context clear (pulse)
    input  wire                                   xc_valid,
    input  wire [                            3:0] xc_ctx,
    // empty flags (sector s of context c in bit c * 8 + s), for the context state
    output wire [                  XOR_CTX*8-1:0] xs_empty
);
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam integer W = AXI_DW;
  localparam integer WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam integer IW = SECTOR_INFO_BYTES / (W / 8);
  localparam integer HIW = IW / 2;
  localparam integer BANK_DEPTH = XOR_CTX * 8 * HIW;
  localparam integer BA_W = $clog2(BANK_DEPTH);
  localparam integer CTX_HW = 8 * HIW;
  localparam integer NSEC = XOR_CTX * 8;
  localparam integer CX_W = $clog2(XOR_CTX);
  localparam integer FIFO_DEPTH = 4;
  localparam [WORD_W-1:0] WORD_LAST = IW[WORD_W-1:0] - {{(WORD_W - 1) {1'b0}}, 1'b1};
  localparam [3:0] FIFO_ROOM = 4'd3;

  `BNF_ELAB_CHECK(g_chk_ctx, XOR_CTX >= 2 && XOR_CTX <= 16 && (1 << CX_W) == XOR_CTX)
  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_iw_even, (IW % 2) == 0)
  `BNF_ELAB_CHECK(g_chk_words, IW <= BC_MAX * Z_MAX / AXI_DW)

  // ---------------------------------------------------------------- declarations
  // Empty flags, sector s of context c in bit c * 8 + s
  reg     [            NSEC-1:0] em_q;
  reg     [            NSEC-1:0] em_nxt;
  // Accumulate stage 0 (input register) and stage 1 (write)
  reg                            a0_valid_q;
  reg     [                 3:0] a0_ctx_q;
  reg     [                 2:0] a0_sec_q;
  reg     [          WORD_W-1:0] a0_word_q;
  reg     [               W-1:0] a0_data_q;
  wire                           a0_empty;
  wire                           a0_rd;
  wire                           a0_bank;
  wire    [            BA_W-1:0] a0_addr;
  reg                            a1_valid_q;
  reg                            a1_rd_q;
  reg                            a1_bank_q;
  reg     [            BA_W-1:0] a1_addr_q;
  reg     [               W-1:0] a1_data_q;
  reg     [                 3:0] a1_ctx_q;
  wire                           a1_wr;
  wire                           a1_drop;
  wire    [               W-1:0] a1_wdata;
  // Readout engine
  reg                            ro_busy_q;
  reg                            ro_zero_q;
  reg     [                 3:0] ro_ctx_q;
  reg     [                 2:0] ro_sec_q;
  reg     [          WORD_W-1:0] ro_word_q;
  wire                           ro_bank;
  wire    [            BA_W-1:0] ro_addr;
  wire                           ro_bank_free;
  wire                           ro_room;
  wire                           ro_issue;
  wire                           ro_rd;
  wire                           ro_take;
  reg                            ro_ret_q;
  reg                            ro_ret_zero_q;
  reg                            ro_ret_bank_q;
  reg                            ro_ret_last_q;
  wire    [               W-1:0] ro_ret_data;
  wire                           of_wr_ready;
  wire    [$clog2(FIFO_DEPTH):0] of_count;
  // Banks
  reg     [                 1:0] bk_en;
  reg     [                 1:0] bk_we;
  reg     [            BA_W-1:0] bk_addr       [0:1];
  reg     [               W-1:0] bk_wdata      [0:1];
  wire    [               W-1:0] bk_rdata      [0:1];

  // ---------------------------------------------------------------- empty flags
  // A sector turns non-empty with its last accumulated word, empty when a readout takes it or
  // its context is cleared; a clear or readout in the same cycle wins (it is later in order).
  integer                        e;
  always @* begin
    em_nxt = em_q;
    if (a0_valid_q && (a0_word_q == WORD_LAST)) begin
      em_nxt[{a0_ctx_q[CX_W-1:0], a0_sec_q}] = 1'b0;
    end
    if (ro_take) begin
      em_nxt[{xr_req_ctx[CX_W-1:0], xr_req_sec}] = 1'b1;
    end
    if (xc_valid) begin
      for (e = 0; e < 8; e = e + 1) begin
        em_nxt[{xc_ctx[CX_W-1:0], e[2:0]}] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_q <= {NSEC{1'b1}};
    end else begin
      em_q <= em_nxt;
    end
  end

  // ---------------------------------------------------------------- accumulate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a0_valid_q <= 1'b0;
      a1_valid_q <= 1'b0;
    end else begin
      a0_valid_q <= xa_valid;
      a1_valid_q <= a0_valid_q;
    end
  end

  always @(posedge clk) begin
    if (xa_valid) begin
      a0_ctx_q  <= xa_ctx;
      a0_sec_q  <= xa_sec;
      a0_word_q <= xa_word;
      a0_data_q <= xa_data;
    end
    if (a0_valid_q) begin
      a1_rd_q   <= a0_rd;
      a1_bank_q <= a0_bank;
      a1_addr_q <= a0_addr;
      a1_data_q <= a0_data_q;
      a1_ctx_q  <= a0_ctx_q;
    end
  end

  assign a0_empty      = em_q[{a0_ctx_q[CX_W-1:0], a0_sec_q}];
  assign a0_rd         = a0_valid_q && !a0_empty;
  assign a0_bank       = a0_word_q[0];
  assign a0_addr       = f_addr(a0_ctx_q, a0_sec_q, a0_word_q);
  // The write of stage 1 loses its bank to a stage-0 read of the same bank.
  assign a1_drop       = a1_valid_q && a0_rd && (a0_bank == a1_bank_q);
  assign a1_wr         = a1_valid_q && !a1_drop;
  assign a1_wdata      = a1_rd_q ? (a1_data_q ^ bk_rdata[a1_bank_q]) : a1_data_q;

  assign xs_empty      = em_q;
  assign xa_drop_valid = a1_drop;
  assign xa_drop_ctx   = a1_ctx_q;

  // Bank address of word w of sector s of context c: (c * 8 * IW + s * IW + w) / 2.
  function automatic [BA_W-1:0] f_addr(input [3:0] c, input [2:0] s, input [WORD_W-1:0] w);
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      sum = ({28'd0, c} * CTX_HW) + ({29'd0, s} * HIW) + ({{(32 - WORD_W) {1'b0}}, w} >> 1);
      f_addr = sum[BA_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------- readout
  assign xr_req_ready = !ro_busy_q;
  assign ro_take      = xr_req_valid && xr_req_ready;
  assign ro_bank      = ro_word_q[0];
  assign ro_addr      = f_addr(ro_ctx_q, ro_sec_q, ro_word_q);
  assign ro_bank_free = !(a0_rd && (a0_bank == ro_bank)) && !(a1_wr && (a1_bank_q == ro_bank));
  // Room for the word in flight and this one.
  assign ro_room      = ({1'b0, of_count} + {3'b000, ro_ret_q}) < FIFO_ROOM;
  assign ro_issue     = ro_busy_q && ro_room && (ro_zero_q || ro_bank_free);
  assign ro_rd        = ro_issue && !ro_zero_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_busy_q <= 1'b0;
      ro_ret_q  <= 1'b0;
    end else begin
      if (ro_take) begin
        ro_busy_q <= 1'b1;
      end else if (ro_issue && (ro_word_q == WORD_LAST)) begin
        ro_busy_q <= 1'b0;
      end
      ro_ret_q <= ro_issue;
    end
  end

  always @(posedge clk) begin
    if (ro_take) begin
      ro_ctx_q  <= xr_req_ctx;
      ro_sec_q  <= xr_req_sec;
      ro_zero_q <= em_q[{xr_req_ctx[CX_W-1:0], xr_req_sec}];
      ro_word_q <= {WORD_W{1'b0}};
    end else if (ro_issue) begin
      ro_word_q <= ro_word_q + {{(WORD_W - 1) {1'b0}}, 1'b1};
    end
    if (ro_issue) begin
      ro_ret_zero_q <= ro_zero_q;
      ro_ret_bank_q <= ro_bank;
      ro_ret_last_q <= (ro_word_q == WORD_LAST);
    end
  end

  assign ro_ret_data = ro_ret_zero_q ? {W{1'b0}} : bk_rdata[ro_ret_bank_q];

  bnf_fifo_sync #(
      .WIDTH(W + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ro_ret_q),
      .wr_ready(of_wr_ready),
      .wr_data ({ro_ret_last_q, ro_ret_data}),
      .rd_valid(xr_valid),
      .rd_ready(xr_ready),
      .rd_data ({xr_last, xr_data}),
      .count   (of_count)
  );

  // ---------------------------------------------------------------- banks
  // Per bank at most one of: the stage-0 read, the stage-1 write, the readout read.
  integer b;
  always @* begin
    for (b = 0; b < 2; b = b + 1) begin
      bk_en[b]    = 1'b0;
      bk_we[b]    = 1'b0;
      bk_addr[b]  = ro_addr;
      bk_wdata[b] = a1_wdata;
      if (a0_rd && (a0_bank == b[0])) begin
        bk_en[b]   = 1'b1;
        bk_addr[b] = a0_addr;
      end else if (a1_wr && (a1_bank_q == b[0])) begin
        bk_en[b]   = 1'b1;
        bk_we[b]   = 1'b1;
        bk_addr[b] = a1_addr_q;
      end else if (ro_rd && (ro_bank == b[0])) begin
        bk_en[b] = 1'b1;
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

  // The FIFO's room is kept by ro_room; wr_ready is only checked by its checker.
  wire xs_unused;
  assign xs_unused = ^{of_wr_ready, xc_ctx};

endmodule
