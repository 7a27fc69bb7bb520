// bnf_regs_xor: cross-die XOR parity registers of the register file (0x0D00 .. 0x0DFF; map in
// the Cross-die XOR parity page, section Registers).
//
// Function: XOR_CTRL (xor_en, RW, byte-strobed), XOR_INFO, XOR_CTX_STATE[0..15] (zero for a
//   context not below XOR_CTX), XOR_ERR_CNT and XOR_REB_CNT (read only, from the unit).
// Read port: rd_addr is the APB address of the setup phase; rd_hit, rd_ro and rd_data are
//   combinational (registered by bnf_regs). Write port: wr with wr_addr (the registered address
//   of the access phase), pwdata and pstrb.
// Latency: cfg_xor_en changes the cycle after the write.
`include "bnf_assert.vh"

module bnf_regs_xor #(
    parameter integer XOR_CTX = 4
) (
    // clock and reset
    input  wire                  clk,
    input  wire                  rst_n,
    // register access
    input  wire                  wr,
    input  wire [          15:0] wr_addr,
    input  wire [          31:0] pwdata,
    input  wire [           3:0] pstrb,
    input  wire [          15:0] rd_addr,
    output reg                   rd_hit,
    output reg                   rd_ro,
    output reg  [          31:0] rd_data,
    // unit status
    input  wire [XOR_CTX*32-1:0] sts_xor_ctx_state,
    input  wire [          31:0] sts_xor_err_cnt,
    input  wire [          31:0] sts_xor_reb_cnt,
    input  wire                  sts_xor_rb_busy,
    // configuration
    output wire                  cfg_xor_en
);

  localparam [15:0] A_XOR_CTRL = 16'h0D00;
  localparam [15:0] A_XOR_INFO = 16'h0D04;
  localparam [15:0] A_XOR_CTX_STATE = 16'h0D10;  // context c at A_XOR_CTX_STATE + 4 * c
  localparam [15:0] A_XOR_ERR_CNT = 16'h0D50;
  localparam [15:0] A_XOR_REB_CNT = 16'h0D54;
  localparam [3:0] XOR_CTX4 = XOR_CTX[3:0];

  `BNF_ELAB_CHECK(g_chk_ctx, XOR_CTX >= 2 && XOR_CTX <= 16)

  reg              xr_en_q;
  wire [16*32-1:0] xr_state16;
  wire [      3:0] rd_ctx;

  assign xr_state16 = {{((16 - XOR_CTX) * 32) {1'b0}}, sts_xor_ctx_state};
  assign rd_ctx     = rd_addr[5:2] - 4'd4;

  always @* begin
    rd_hit  = 1'b1;
    rd_ro   = 1'b1;
    rd_data = 32'd0;
    if (rd_addr == A_XOR_CTRL) begin
      rd_ro   = 1'b0;
      rd_data = {31'd0, xr_en_q};
    end else if (rd_addr == A_XOR_INFO) begin
      rd_data = {23'd0, sts_xor_rb_busy, 4'd0, XOR_CTX4};
    end else if ((rd_addr >= A_XOR_CTX_STATE) && (rd_addr < A_XOR_ERR_CNT)) begin
      rd_data = xr_state16[rd_ctx*32+:32];
    end else if (rd_addr == A_XOR_ERR_CNT) begin
      rd_data = sts_xor_err_cnt;
    end else if (rd_addr == A_XOR_REB_CNT) begin
      rd_data = sts_xor_reb_cnt;
    end else begin
      rd_hit = 1'b0;
      rd_ro  = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xr_en_q <= 1'b0;
    end else if (wr && (wr_addr == A_XOR_CTRL) && pstrb[0]) begin
      xr_en_q <= pwdata[0];
    end
  end

  assign cfg_xor_en = xr_en_q;

  // Only bit 0 of the written word is a field.
  wire xr_unused;
  assign xr_unused = ^{pwdata[31:1], pstrb[3:1]};

endmodule
