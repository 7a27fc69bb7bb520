// bnf_regs_chan: per-channel flash timing registers of the register file (0x1000 + 0x40 * c).
//
// Function: CH_TIMING0..2 and CH_CTRL for every channel, byte-strobed writes, read decode.
//   Fields go out as flattened vectors, channel c in [c*W +: W].
// Read port: rd_addr is the APB address of the setup phase; rd_hit and rd_data are
//   combinational (registered by bnf_regs). Write port: wr with wr_addr (the registered address
//   of the access phase), pwdata and pstrb.
// Latency: a field changes the cycle after the write.
`include "bnf_assert.vh"

module bnf_regs_chan #(
    parameter integer NUM_CH = 8
) (
    // clock and reset
    input  wire                 clk,
    input  wire                 rst_n,
    // register access
    input  wire                 wr,
    input  wire [         15:0] wr_addr,
    input  wire [         31:0] pwdata,
    input  wire [          3:0] pstrb,
    input  wire [         15:0] rd_addr,
    output reg                  rd_hit,
    output reg  [         31:0] rd_data,
    // fields (channel c in [c*W +: W])
    output reg  [ NUM_CH*8-1:0] cfg_t_wb,
    output reg  [ NUM_CH*8-1:0] cfg_t_whr,
    output reg  [ NUM_CH*8-1:0] cfg_t_adl,
    output reg  [ NUM_CH*8-1:0] cfg_t_ccs,
    output reg  [ NUM_CH*8-1:0] cfg_t_rhw,
    output reg  [ NUM_CH*8-1:0] cfg_t_rr,
    output reg  [NUM_CH*16-1:0] cfg_t_feat,
    output reg  [NUM_CH*16-1:0] cfg_t_rst,
    output reg  [NUM_CH*16-1:0] cfg_t_susp,
    output reg  [   NUM_CH-1:0] cfg_poll_mode,
    output reg  [NUM_CH*16-1:0] cfg_poll_interval
);

  // Byte offsets (doc/registers.rst): channel c at A_CH_BASE + A_CH_STRIDE * c.
  localparam [15:0] A_CH_BASE = 16'h1000;
  localparam [15:0] A_CH_STRIDE = 16'h0040;
  localparam [15:0] A_CH_TIMING0 = 16'h0000;
  localparam [15:0] A_CH_TIMING1 = 16'h0004;
  localparam [15:0] A_CH_TIMING2 = 16'h0008;
  localparam [15:0] A_CH_CTRL = 16'h000C;

  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 1 && NUM_CH <= 8)

  // Register address of channel c, offset off.
  function automatic [15:0] f_addr(input [15:0] c, input [15:0] off);
    begin
      f_addr = A_CH_BASE + A_CH_STRIDE * c + off;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin : p_write
    integer c;
    if (!rst_n) begin
      cfg_t_wb          <= {NUM_CH{8'd20}};
      cfg_t_whr         <= {NUM_CH{8'd24}};
      cfg_t_adl         <= {NUM_CH{8'd60}};
      cfg_t_ccs         <= {NUM_CH{8'd60}};
      cfg_t_rhw         <= {NUM_CH{8'd40}};
      cfg_t_rr          <= {NUM_CH{8'd8}};
      cfg_t_feat        <= {NUM_CH{16'd200}};
      cfg_t_rst         <= {NUM_CH{16'd1000}};
      cfg_t_susp        <= {NUM_CH{16'd400}};
      cfg_poll_mode     <= {NUM_CH{1'b0}};
      cfg_poll_interval <= {NUM_CH{16'd64}};
    end else if (wr) begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (wr_addr == f_addr(c[15:0], A_CH_TIMING0)) begin
          if (pstrb[0]) cfg_t_wb[c*8+:8] <= pwdata[7:0];
          if (pstrb[1]) cfg_t_whr[c*8+:8] <= pwdata[15:8];
          if (pstrb[2]) cfg_t_adl[c*8+:8] <= pwdata[23:16];
          if (pstrb[3]) cfg_t_ccs[c*8+:8] <= pwdata[31:24];
        end
        if (wr_addr == f_addr(c[15:0], A_CH_TIMING1)) begin
          if (pstrb[0]) cfg_t_rhw[c*8+:8] <= pwdata[7:0];
          if (pstrb[1]) cfg_t_rr[c*8+:8] <= pwdata[15:8];
          if (pstrb[2]) cfg_t_feat[c*16+:8] <= pwdata[23:16];
          if (pstrb[3]) cfg_t_feat[c*16+8+:8] <= pwdata[31:24];
        end
        if (wr_addr == f_addr(c[15:0], A_CH_TIMING2)) begin
          if (pstrb[0]) cfg_t_rst[c*16+:8] <= pwdata[7:0];
          if (pstrb[1]) cfg_t_rst[c*16+8+:8] <= pwdata[15:8];
          if (pstrb[2]) cfg_t_susp[c*16+:8] <= pwdata[23:16];
          if (pstrb[3]) cfg_t_susp[c*16+8+:8] <= pwdata[31:24];
        end
        if (wr_addr == f_addr(c[15:0], A_CH_CTRL)) begin
          if (pstrb[0]) cfg_poll_mode[c] <= pwdata[0];
          if (pstrb[2]) cfg_poll_interval[c*16+:8] <= pwdata[23:16];
          if (pstrb[3]) cfg_poll_interval[c*16+8+:8] <= pwdata[31:24];
        end
      end
    end
  end

  always @* begin : p_read
    integer c;
    rd_hit  = 1'b0;
    rd_data = 32'd0;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (rd_addr == f_addr(c[15:0], A_CH_TIMING0)) begin
        rd_hit  = 1'b1;
        rd_data = {cfg_t_ccs[c*8+:8], cfg_t_adl[c*8+:8], cfg_t_whr[c*8+:8], cfg_t_wb[c*8+:8]};
      end
      if (rd_addr == f_addr(c[15:0], A_CH_TIMING1)) begin
        rd_hit  = 1'b1;
        rd_data = {cfg_t_feat[c*16+:16], cfg_t_rr[c*8+:8], cfg_t_rhw[c*8+:8]};
      end
      if (rd_addr == f_addr(c[15:0], A_CH_TIMING2)) begin
        rd_hit  = 1'b1;
        rd_data = {cfg_t_susp[c*16+:16], cfg_t_rst[c*16+:16]};
      end
      if (rd_addr == f_addr(c[15:0], A_CH_CTRL)) begin
        rd_hit  = 1'b1;
        rd_data = {cfg_poll_interval[c*16+:16], 15'd0, cfg_poll_mode[c]};
      end
    end
  end

endmodule
