// bnf_crc32: CRC-32 as zlib computes it, up to DW/8 bytes per cycle.
//
// Function: reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final inversion. init
//   restarts the state; en absorbs the low nbytes bytes of data (byte 0 = data[7:0] first);
//   with init and en together the bytes start a new CRC. crc is the inverted state register:
//   the finished CRC of everything absorbed, valid the cycle after the last en.
// Structure: absorbing n bytes b from state s gives (s >> 8n) ^ C(b ^ s), where C is the CRC
//   from a zero state and s is XORed into the first four bytes (s >> 8n is zero for n >= 4).
//   Leading zero bytes do not change C from a zero state, so the n valid bytes are moved to the
//   top of a DW-bit word by a byte shifter and go through one fixed XOR matrix of DW inputs,
//   whose rows are computed at elaboration; each output bit is a balanced XOR reduction.
// Timing: state to state is an XOR, a byte mask, log2(DW/8)+1 levels of byte shifter, a
//   log2(DW)-level XOR tree and a 2:1 multiplexer: one cycle at 500 MHz for DW up to 128.
// Latency: one cycle.
`include "bnf_assert.vh"

module bnf_crc32 #(
    parameter integer DW = 128
) (
    // clock and reset
    input  wire                  clk,
    input  wire                  rst_n,
    // control
    input  wire                  init,
    input  wire                  en,
    input  wire [$clog2(DW/8):0] nbytes,
    // data
    input  wire [        DW-1:0] data,
    // result
    output wire [          31:0] crc
);

  localparam integer NB = DW / 8;
  localparam integer NBW = $clog2(NB) + 1;
  localparam [31:0] CRC_POLY = 32'hEDB88320;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  // Bytes of the state that overlap the data word.
  localparam integer SB = (NB < 4) ? NB : 4;
  localparam [NBW-1:0] NB_VAL = NB[NBW-1:0];

  `BNF_ELAB_CHECK(g_chk_dw, DW >= 8 && DW <= 128 && (DW / 8) * 8 == DW)

  // Row i of the zero-state CRC matrix of a DW-bit message: bit j is set when message bit j
  // (processed in order 0 .. DW-1) flips CRC bit i. Column j is the polynomial advanced by the
  // DW-1-j zero bits that follow bit j.
  function [DW-1:0] f_row(input integer i);
    integer j;
    reg [31:0] col;
    reg [DW-1:0] row;
    begin
      col = CRC_POLY;
      for (j = DW - 1; j >= 0; j = j - 1) begin
        row[j] = ((col >> i) & 32'h1) != 32'h0;
        col = col[0] ? ((col >> 1) ^ CRC_POLY) : (col >> 1);
      end
      f_row = row;
    end
  endfunction

  reg  [   31:0] cr_state_q;
  wire [   31:0] cr_base;
  reg  [ DW-1:0] cr_msg;
  reg  [   31:0] cr_residual;
  wire [NBW-1:0] cr_align;
  reg  [ DW-1:0] cr_aligned;
  wire [   31:0] cr_matrix;
  wire [   31:0] cr_absorbed;
  wire [   31:0] cr_state_nxt;
  wire [   31:0] cr_nbytes_ext;

  assign cr_nbytes_ext = {{(32 - NBW) {1'b0}}, nbytes};

  assign cr_base = init ? CRC_INIT : cr_state_q;

  // Valid bytes with the state folded into the first four; invalid bytes are zero.
  integer k;
  always @* begin
    for (k = 0; k < NB; k = k + 1) begin
      if (k < cr_nbytes_ext) begin
        if (k < SB) begin
          cr_msg[k*8+:8] = data[k*8+:8] ^ cr_base[k*8+:8];
        end else begin
          cr_msg[k*8+:8] = data[k*8+:8];
        end
      end else begin
        cr_msg[k*8+:8] = 8'h00;
      end
    end
  end

  // The part of the state that is not shifted out by fewer than four bytes.
  integer q;
  always @* begin
    cr_residual = 32'h0;
    for (q = 0; q < 4; q = q + 1) begin
      if (cr_nbytes_ext == q) begin
        cr_residual = cr_base >> (8 * q);
      end
    end
  end

  // Move the valid bytes to the top of the word: shift up by NB - nbytes bytes.
  assign cr_align = NB_VAL - nbytes;

  integer s;
  always @* begin
    cr_aligned = cr_msg;
    for (s = 0; s < NBW; s = s + 1) begin
      if (cr_align[s]) begin
        cr_aligned = cr_aligned << (8 * (1 << s));
      end
    end
  end

  genvar i;
  generate
    for (i = 0; i < 32; i = i + 1) begin : g_matrix
      localparam [DW-1:0] ROW = f_row(i);
      assign cr_matrix[i] = ^(cr_aligned & ROW);
    end
  endgenerate

  assign cr_absorbed  = cr_residual ^ cr_matrix;
  assign cr_state_nxt = en ? cr_absorbed : cr_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_state_q <= CRC_INIT;
    end else begin
      cr_state_q <= cr_state_nxt;
    end
  end

  assign crc = ~cr_state_q;

endmodule
