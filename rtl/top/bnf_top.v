// bnf_top: Basalt-NFC NAND flash back-end controller.
//
// Function: fetches commands from four submission rings in system memory over AXI4, schedules
// them on NUM_CH channels of DIES_PER_CH dies, moves page data through the codeword buffer and
// the LDPC codec, and writes completions to one completion ring. Registers behind APB4.
// Clocks: clk (core) for everything but the PHY side of each PHY adapter, which runs on
// phy_clk[c]. Resets: rst_n and phy_rst_n[c], active low, asynchronous assert, synchronized
// deassert inside. Handshakes: AXI4 and APB4 as specified; PHY interface per
// doc/interfaces.rst. Latency and throughput: doc/architecture.rst.
`include "bnf_assert.vh"

module bnf_top #(
    parameter integer NUM_CH = 8,  // channels
    parameter integer DIES_PER_CH = 4,  // dies (chip enables) per channel
    parameter integer NUM_PLANES = 2,  // planes per die
    parameter integer NUM_TAGS = 64,  // outstanding commands
    parameter integer PREFETCH = 8,  // descriptors prefetched per ring
    parameter integer AXI_DW = 128,  // AXI data width, buffer word width
    parameter integer AXI_IDW = 4,  // AXI ID width
    parameter integer AXI_AW = 48,  // AXI address width
    parameter integer NUM_BF = 2,  // bit-flip decoders
    parameter integer CPC = 2,  // circulants per cycle, encoder and min-sum decoder
    parameter integer BF_COL_PER_CYC = 1,  // bit-flip: 1 block column / 0 circulant per cycle
    parameter integer Z_MAX = 128,  // largest circulant size
    parameter integer BC_MAX = 144,  // largest number of block columns
    parameter integer BR_MAX = 14,  // largest number of block rows
    parameter integer NUM_CODES = 4,  // resident codes
    parameter integer BUF_SLOTS = 128,  // codeword buffer slots
    parameter integer BUF_BANKS = 4  // codeword buffer banks
) (
    // Core clock, reset, scan
    input wire clk,  // core clock
    input wire rst_n,  // core reset, active low
    input wire test_mode,  // scan: clock gates on, reset sync bypassed
    // APB4 slave
    input wire [15:0] paddr,  // byte address
    input wire psel,  // select
    input wire penable,  // access phase
    input wire pwrite,  // write
    input wire [31:0] pwdata,  // write data
    input wire [3:0] pstrb,  // write strobes
    input wire [2:0] pprot,  // protection (ignored)
    output wire [31:0] prdata,  // read data
    output wire pready,  // ready
    output wire pslverr,  // error
    // AXI4 master: write address
    output wire [AXI_IDW-1:0] m_axi_awid,  // ID
    output wire [AXI_AW-1:0] m_axi_awaddr,  // address
    output wire [7:0] m_axi_awlen,  // beats - 1
    output wire [2:0] m_axi_awsize,  // bytes per beat, log2
    output wire [1:0] m_axi_awburst,  // INCR
    output wire [3:0] m_axi_awcache,  // bufferable, modifiable
    output wire [2:0] m_axi_awprot,  // protection
    output wire m_axi_awvalid,  // valid
    input wire m_axi_awready,  // ready
    // AXI4 master: write data
    output wire [AXI_DW-1:0] m_axi_wdata,  // data
    output wire [AXI_DW/8-1:0] m_axi_wstrb,  // byte strobes
    output wire m_axi_wlast,  // last beat
    output wire m_axi_wvalid,  // valid
    input wire m_axi_wready,  // ready
    // AXI4 master: write response
    input wire [AXI_IDW-1:0] m_axi_bid,  // ID
    input wire [1:0] m_axi_bresp,  // response
    input wire m_axi_bvalid,  // valid
    output wire m_axi_bready,  // ready
    // AXI4 master: read address
    output wire [AXI_IDW-1:0] m_axi_arid,  // ID
    output wire [AXI_AW-1:0] m_axi_araddr,  // address
    output wire [7:0] m_axi_arlen,  // beats - 1
    output wire [2:0] m_axi_arsize,  // bytes per beat, log2
    output wire [1:0] m_axi_arburst,  // INCR
    output wire [3:0] m_axi_arcache,  // bufferable, modifiable
    output wire [2:0] m_axi_arprot,  // protection
    output wire m_axi_arvalid,  // valid
    input wire m_axi_arready,  // ready
    // AXI4 master: read data
    input wire [AXI_IDW-1:0] m_axi_rid,  // ID
    input wire [AXI_DW-1:0] m_axi_rdata,  // data
    input wire [1:0] m_axi_rresp,  // response
    input wire m_axi_rlast,  // last beat
    input wire m_axi_rvalid,  // valid
    output wire m_axi_rready,  // ready
    // Interrupts, level, active high
    output wire irq_cmpl,  // completions (coalesced)
    output wire irq_err,  // errors (ERR_STATUS & ~ERR_MASK)
    // PHY interface, channel c in bit c (16-bit buses in [c*16 +: 16], dies in
    // [c*DIES_PER_CH +: DIES_PER_CH])
    input wire [NUM_CH-1:0] phy_clk,  // PHY clock per channel
    input wire [NUM_CH-1:0] phy_rst_n,  // PHY reset per channel, active low
    output wire [NUM_CH-1:0] phy_cle,  // command cycle, byte on dout[7:0]
    output wire [NUM_CH-1:0] phy_ale,  // address cycle, byte on dout[7:0]
    output wire [NUM_CH-1:0] phy_wen,  // data-in cycle, word on dout
    output wire [NUM_CH-1:0] phy_ren,  // data-out request
    output wire [NUM_CH*16-1:0] phy_dout,  // command, address, data to dies
    input wire [NUM_CH*16-1:0] phy_din,  // data from dies
    input wire [NUM_CH-1:0] phy_din_valid,  // phy_din carries a requested word
    output wire [NUM_CH*DIES_PER_CH-1:0] phy_ce_n,  // chip enables, active low
    input wire [NUM_CH*DIES_PER_CH-1:0] phy_rb_n  // ready/busy, low while busy
);

  // --------------------------------------------------------------------------------------------
  // Parameter checks
  // --------------------------------------------------------------------------------------------
  `BNF_ELAB_CHECK(g_chk_num_ch, NUM_CH >= 1 && NUM_CH <= 8)
  `BNF_ELAB_CHECK(g_chk_dies, DIES_PER_CH >= 1 && DIES_PER_CH <= 8)
  `BNF_ELAB_CHECK(g_chk_total_dies, NUM_CH * DIES_PER_CH <= 32)
  `BNF_ELAB_CHECK(g_chk_planes, NUM_PLANES == 1 || NUM_PLANES == 2)
  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && NUM_TAGS <= 64 && (NUM_TAGS & (NUM_TAGS - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_prefetch, PREFETCH >= 1 && PREFETCH <= 8)
  `BNF_ELAB_CHECK(g_chk_axi_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_axi_idw, AXI_IDW == 4)
  `BNF_ELAB_CHECK(g_chk_axi_aw, AXI_AW >= 32 && AXI_AW <= 64)
  `BNF_ELAB_CHECK(g_chk_num_bf, NUM_BF >= 1 && NUM_BF <= 4)
  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_z_max, Z_MAX == 32 || Z_MAX == 64 || Z_MAX == 128)
  `BNF_ELAB_CHECK(g_chk_word_z, (AXI_DW % Z_MAX == 0) || (Z_MAX % AXI_DW == 0))
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 8 && (BUF_SLOTS & (BUF_SLOTS - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_banks, BUF_BANKS == 1 || BUF_BANKS == 2 || BUF_BANKS == 4)

  // --------------------------------------------------------------------------------------------
  // The units are wired below as they land; until then the outputs are held inactive.
  // --------------------------------------------------------------------------------------------
  assign prdata        = 32'd0;
  assign pready        = 1'b1;
  assign pslverr       = psel & penable;
  assign m_axi_awid    = {AXI_IDW{1'b0}};
  assign m_axi_awaddr  = {AXI_AW{1'b0}};
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = 3'd0;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata   = {AXI_DW{1'b0}};
  assign m_axi_wstrb   = {(AXI_DW / 8) {1'b0}};
  assign m_axi_wlast   = 1'b0;
  assign m_axi_wvalid  = 1'b0;
  assign m_axi_bready  = 1'b1;
  assign m_axi_arid    = {AXI_IDW{1'b0}};
  assign m_axi_araddr  = {AXI_AW{1'b0}};
  assign m_axi_arlen   = 8'd0;
  assign m_axi_arsize  = 3'd0;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready  = 1'b1;
  assign irq_cmpl      = 1'b0;
  assign irq_err       = 1'b0;
  assign phy_cle       = {NUM_CH{1'b0}};
  assign phy_ale       = {NUM_CH{1'b0}};
  assign phy_wen       = {NUM_CH{1'b0}};
  assign phy_ren       = {NUM_CH{1'b0}};
  assign phy_dout      = {(NUM_CH * 16) {1'b0}};
  assign phy_ce_n      = {(NUM_CH * DIES_PER_CH) {1'b1}};

endmodule
