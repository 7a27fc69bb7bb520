// bnf_ldpc_col_unpack: buffer-word stream to block-column stream.
//
// Function: a buffer word of AXI_DW bits holds W / Z block columns of Z = 2**z_log2 bits
//   (the Codec page, "Bit order and layout": column k of a word in bits k*Z .. k*Z + Z - 1).
//   The word is held in a register and its columns leave one per transfer, lowest first; the
//   output column is zero above bit Z. z_log2 must stay constant while a word is held, and a
//   job's stream must end on a whole word (the code table's header check guarantees it).
// Latency: a word is registered (one cycle); its first column is offered in the next cycle.
// Handshakes: in (valid/ready, payload held by the source), out (valid/ready, out_valid from a
//   flop). in_ready is high when no word is held or the held word's last column leaves in this
//   cycle, so a stream of one column per word runs at one word per cycle.
// Timing: the held word shifts down by Z after each column (a multiplexer over the
//   log2(Z_MAX) + 1 circulant sizes); the output is the low Z bits of the register, masked.
`include "bnf_assert.vh"

module bnf_ldpc_col_unpack #(
    parameter integer Z_MAX  = 128,
    parameter integer AXI_DW = 128
) (
    // clock and reset
    input  wire                               clk,
    input  wire                               rst_n,
    // circulant size of the current job
    input  wire [$clog2($clog2(Z_MAX)+1)-1:0] z_log2,
    // word stream in
    input  wire                               in_valid,
    output wire                               in_ready,
    input  wire [                 AXI_DW-1:0] in_data,
    // column stream out
    output wire                               out_valid,
    input  wire                               out_ready,
    output wire [                  Z_MAX-1:0] out_data
);

  localparam integer LOG2_Z = $clog2(Z_MAX);
  localparam integer LOG2_W = $clog2(AXI_DW);
  localparam integer ZL_W = $clog2(LOG2_Z + 1);
  // Column index within a word: up to AXI_DW / 2 columns (Z >= 2).
  localparam integer SUB_W = (LOG2_W > 1) ? LOG2_W : 1;

  `BNF_ELAB_CHECK(g_chk_z_max, Z_MAX >= 2 && (1 << LOG2_Z) == Z_MAX)
  `BNF_ELAB_CHECK(g_chk_axi_dw, (1 << LOG2_W) == AXI_DW && Z_MAX <= AXI_DW)

  reg               cu_hold_q;
  reg  [AXI_DW-1:0] cu_word_q;
  reg  [ SUB_W-1:0] cu_sub_q;
  wire [ SUB_W-1:0] cu_sub_last;
  wire              cu_last;
  wire              cu_take;
  wire              cu_give;
  reg  [AXI_DW-1:0] cu_shifted;
  wire [ Z_MAX-1:0] cu_zmask;

  // Index of the last column of a word: W / Z - 1.
  assign cu_sub_last = (({{(SUB_W - 1) {1'b0}}, 1'b1} << (LOG2_W - {{(32 - ZL_W) {1'b0}}, z_log2}))
      - {{(SUB_W - 1) {1'b0}}, 1'b1});
  assign cu_last = (cu_sub_q == cu_sub_last);
  assign cu_give = cu_hold_q && out_ready;
  assign in_ready = !cu_hold_q || (out_ready && cu_last);
  assign cu_take = in_valid && in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cu_hold_q <= 1'b0;
      cu_sub_q  <= {SUB_W{1'b0}};
    end else begin
      if (cu_take) begin
        cu_hold_q <= 1'b1;
      end else if (cu_give && cu_last) begin
        cu_hold_q <= 1'b0;
      end
      if (cu_give) begin
        cu_sub_q <= cu_last ? {SUB_W{1'b0}} : cu_sub_q + {{(SUB_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // The held word moves down by one column per transfer: the next column is always bits
  // Z-1:0.
  integer m;
  always @* begin
    cu_shifted = cu_word_q;
    for (m = 0; m <= LOG2_Z; m = m + 1) begin
      if ({{(32 - ZL_W) {1'b0}}, z_log2} == m) begin
        cu_shifted = cu_word_q >> (1 << m);
      end
    end
  end

  always @(posedge clk) begin
    if (cu_take) begin
      cu_word_q <= in_data;
    end else if (cu_give) begin
      cu_word_q <= cu_shifted;
    end
  end

  assign cu_zmask  = ~({Z_MAX{1'b1}} << (32'd1 << z_log2));
  assign out_valid = cu_hold_q;
  assign out_data  = cu_word_q[Z_MAX-1:0] & cu_zmask;

endmodule
