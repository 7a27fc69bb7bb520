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
    output wire [ NUM_CH*8-1:0] cfg_t_wb,
    output wire [ NUM_CH*8-1:0] cfg_t_whr,
    output wire [ NUM_CH*8-1:0] cfg_t_adl,
    output wire [ NUM_CH*8-1:0] cfg_t_ccs,
    output wire [ NUM_CH*8-1:0] cfg_t_rhw,
    output wire [ NUM_CH*8-1:0] cfg_t_rr,
    output wire [NUM_CH*16-1:0] cfg_t_feat,
    output wire [NUM_CH*16-1:0] cfg_t_rst,
    output wire [NUM_CH*16-1:0] cfg_t_susp,
    output wire [   NUM_CH-1:0] cfg_poll_mode,
    output wire [NUM_CH*16-1:0] cfg_poll_interval
);

  // Byte offsets (the Registers page): channel c at A_CH_BASE + A_CH_STRIDE * c.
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

  // Reset values (the Registers page, section Flash).
  localparam [31:0] RST_TIMING0 = {8'd60, 8'd60, 8'd24, 8'd20};
  localparam [31:0] RST_TIMING1 = {16'd200, 8'd8, 8'd40};
  localparam [31:0] RST_TIMING2 = {16'd400, 16'd1000};
  localparam [15:0] RST_POLL_INTERVAL = 16'd64;

  // Bytes of cur whose strobe is set take the written data.
  function automatic [31:0] f_merge(input [31:0] cur, input [31:0] wdata, input [3:0] strb);
    begin
      f_merge = (cur & ~{{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}}) |
          (wdata & {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}});
    end
  endfunction

  // One set of registers per channel, each written when the access phase addresses it.
  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_ch
      reg  [31:0] timing0_q;
      reg  [31:0] timing1_q;
      reg  [31:0] timing2_q;
      reg         poll_mode_q;
      reg  [15:0] poll_interval_q;
      // Merged CH_CTRL image; its reserved bits are not stored.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] ctrl_merged;
      /* verilator lint_on UNUSEDSIGNAL */
      wire        wr_timing0;
      wire        wr_timing1;
      wire        wr_timing2;
      wire        wr_ctrl;

      assign wr_timing0  = wr && (wr_addr == f_addr(gc[15:0], A_CH_TIMING0));
      assign wr_timing1  = wr && (wr_addr == f_addr(gc[15:0], A_CH_TIMING1));
      assign wr_timing2  = wr && (wr_addr == f_addr(gc[15:0], A_CH_TIMING2));
      assign wr_ctrl     = wr && (wr_addr == f_addr(gc[15:0], A_CH_CTRL));
      assign ctrl_merged = f_merge({poll_interval_q, 15'd0, poll_mode_q}, pwdata, pstrb);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          timing0_q       <= RST_TIMING0;
          timing1_q       <= RST_TIMING1;
          timing2_q       <= RST_TIMING2;
          poll_mode_q     <= 1'b0;
          poll_interval_q <= RST_POLL_INTERVAL;
        end else begin
          if (wr_timing0) begin
            timing0_q <= f_merge(timing0_q, pwdata, pstrb);
          end
          if (wr_timing1) begin
            timing1_q <= f_merge(timing1_q, pwdata, pstrb);
          end
          if (wr_timing2) begin
            timing2_q <= f_merge(timing2_q, pwdata, pstrb);
          end
          if (wr_ctrl) begin
            poll_mode_q     <= ctrl_merged[0];
            poll_interval_q <= ctrl_merged[31:16];
          end
        end
      end

      assign cfg_t_wb[gc*8+:8]            = timing0_q[7:0];
      assign cfg_t_whr[gc*8+:8]           = timing0_q[15:8];
      assign cfg_t_adl[gc*8+:8]           = timing0_q[23:16];
      assign cfg_t_ccs[gc*8+:8]           = timing0_q[31:24];
      assign cfg_t_rhw[gc*8+:8]           = timing1_q[7:0];
      assign cfg_t_rr[gc*8+:8]            = timing1_q[15:8];
      assign cfg_t_feat[gc*16+:16]        = timing1_q[31:16];
      assign cfg_t_rst[gc*16+:16]         = timing2_q[15:0];
      assign cfg_t_susp[gc*16+:16]        = timing2_q[31:16];
      assign cfg_poll_mode[gc]            = poll_mode_q;
      assign cfg_poll_interval[gc*16+:16] = poll_interval_q;
    end
  endgenerate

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
