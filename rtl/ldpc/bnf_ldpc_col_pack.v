// bnf_ldpc_col_pack: block-column stream to addressed buffer-word stream.
//
// Function: packs block columns of Z = 2**z_log2 bits, W / Z per word, lowest column first
//   (the Codec page, "Bit order and layout"), into buffer words of AXI_DW bits, and numbers the
//   words from a base word address. start loads the base and restarts the packing; it may only
//   be given while no word is pending. Bits at and above Z of an input column are ignored.
// Latency: the word is offered (out_valid) in the cycle after its last column is accepted.
// Handshakes: in (valid/ready; in_ready is high when no complete word waits or the waiting word
//   leaves in this cycle), out (valid/ready, valid and payload from flops, held until ready).
// Timing: the word register shifts down by Z and takes the column into its top Z bits (a
//   multiplexer over the log2(Z_MAX) + 1 circulant sizes); after W / Z columns the first one
//   is in bits Z-1:0.
`include "bnf_assert.vh"

module bnf_ldpc_col_pack #(
    parameter integer Z_MAX  = 128,
    parameter integer AXI_DW = 128,
    parameter integer WORD_W = 8
) (
    // clock and reset
    input  wire                               clk,
    input  wire                               rst_n,
    // circulant size of the current job, restart with the first word address
    input  wire [$clog2($clog2(Z_MAX)+1)-1:0] z_log2,
    input  wire                               start,
    input  wire [                 WORD_W-1:0] base_word,
    // column stream in
    input  wire                               in_valid,
    output wire                               in_ready,
    input  wire [                  Z_MAX-1:0] in_data,
    // word stream out
    output wire                               out_valid,
    input  wire                               out_ready,
    output wire [                 WORD_W-1:0] out_word,
    output wire [                 AXI_DW-1:0] out_data
);

  localparam integer LOG2_Z = $clog2(Z_MAX);
  localparam integer LOG2_W = $clog2(AXI_DW);
  localparam integer ZL_W = $clog2(LOG2_Z + 1);
  localparam integer SUB_W = (LOG2_W > 1) ? LOG2_W : 1;

  `BNF_ELAB_CHECK(g_chk_z_max, Z_MAX >= 2 && (1 << LOG2_Z) == Z_MAX)
  `BNF_ELAB_CHECK(g_chk_axi_dw, (1 << LOG2_W) == AXI_DW && Z_MAX <= AXI_DW)
  `BNF_ELAB_CHECK(g_chk_word_w, WORD_W >= 1)

  reg               cp_valid_q;
  reg  [ SUB_W-1:0] cp_sub_q;
  reg  [AXI_DW-1:0] cp_word_q;
  reg  [WORD_W-1:0] cp_addr_q;
  wire [ SUB_W-1:0] cp_sub_last;
  wire              cp_last;
  wire              cp_take;
  wire              cp_give;
  wire [ Z_MAX-1:0] cp_zmask;
  reg  [AXI_DW-1:0] cp_shifted;

  assign cp_sub_last = (({{(SUB_W - 1) {1'b0}}, 1'b1} << (LOG2_W - {{(32 - ZL_W) {1'b0}}, z_log2}))
      - {{(SUB_W - 1) {1'b0}}, 1'b1});
  assign cp_last = (cp_sub_q == cp_sub_last);
  assign cp_give = cp_valid_q && out_ready;
  assign in_ready = !cp_valid_q || out_ready;
  assign cp_take = in_valid && in_ready;
  assign cp_zmask = ~({Z_MAX{1'b1}} << (32'd1 << z_log2));

  // Shift the word down by one column and put the new column on top.
  integer m;
  always @* begin
    cp_shifted = cp_word_q;
    for (m = 0; m <= LOG2_Z; m = m + 1) begin
      if ({{(32 - ZL_W) {1'b0}}, z_log2} == m) begin
        cp_shifted = (cp_word_q >> (1 << m)) |
            ({{(AXI_DW - Z_MAX) {1'b0}}, in_data & cp_zmask} << (AXI_DW - (1 << m)));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_q <= 1'b0;
      cp_sub_q   <= {SUB_W{1'b0}};
    end else begin
      if (cp_take && cp_last) begin
        cp_valid_q <= 1'b1;
      end else if (cp_give) begin
        cp_valid_q <= 1'b0;
      end
      if (start) begin
        cp_sub_q <= {SUB_W{1'b0}};
      end else if (cp_take) begin
        cp_sub_q <= cp_last ? {SUB_W{1'b0}} : cp_sub_q + {{(SUB_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // After W / Z columns every bit of the word has been replaced.
  always @(posedge clk) begin
    if (cp_take) begin
      cp_word_q <= cp_shifted;
    end
    if (start) begin
      cp_addr_q <= base_word;
    end else if (cp_give) begin
      cp_addr_q <= cp_addr_q + {{(WORD_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign out_valid = cp_valid_q;
  assign out_word  = cp_addr_q;
  assign out_data  = cp_word_q;

endmodule
