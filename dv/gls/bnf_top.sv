// bnf_top (gate-level shell): the synthesized bnf_top netlist behind the RTL's parameter and
// port list, for the top-level testbench's gate-level run (BNF_GLS; Test plan, "Gate-level
// run"). Not part of the design.
//
// Function: the netlist (one flattened module, renamed bnf_top_netlist by the build) has the
// ports of bnf_top but no parameters; this shell takes bnf_top's parameters, so that the
// testbench's instance and the checkers bound to bnf_top's ports with its parameters (AXI and
// APB protocol checkers) stay as they are, and connects every port straight to the netlist.
// Each parameter must equal the value of the configuration the netlist was synthesized for
// (boot-2ch, bnf_gls_cfg_pkg); elaboration fails otherwise. The build also checks the
// netlist's port widths. No logic: latency and handshakes are the netlist's.
`include "bnf_assert.vh"

module bnf_top #(
    // the parameters of bnf_top, each defaulting to the netlist's configuration
    parameter integer NUM_CH = bnf_gls_cfg_pkg::NUM_CH,
    parameter integer DIES_PER_CH = bnf_gls_cfg_pkg::DIES_PER_CH,
    parameter integer NUM_PLANES = bnf_gls_cfg_pkg::NUM_PLANES,
    parameter integer NUM_TAGS = bnf_gls_cfg_pkg::NUM_TAGS,
    parameter integer PREFETCH = bnf_gls_cfg_pkg::PREFETCH,
    parameter integer AXI_DW = bnf_gls_cfg_pkg::AXI_DW,
    parameter integer AXI_IDW = bnf_gls_cfg_pkg::AXI_IDW,
    parameter integer AXI_AW = bnf_gls_cfg_pkg::AXI_AW,
    parameter integer NUM_BF = bnf_gls_cfg_pkg::NUM_BF,
    parameter integer CPC = bnf_gls_cfg_pkg::CPC,
    parameter integer BF_COL_PER_CYC = bnf_gls_cfg_pkg::BF_COL_PER_CYC,
    parameter integer Z_MAX = bnf_gls_cfg_pkg::Z_MAX,
    parameter integer BC_MAX = bnf_gls_cfg_pkg::BC_MAX,
    parameter integer BR_MAX = bnf_gls_cfg_pkg::BR_MAX,
    parameter integer NUM_CODES = bnf_gls_cfg_pkg::NUM_CODES,
    parameter integer BUF_SLOTS = bnf_gls_cfg_pkg::BUF_SLOTS,
    parameter integer BUF_BANKS = bnf_gls_cfg_pkg::BUF_BANKS,
    parameter integer BCH_T_MAX = bnf_gls_cfg_pkg::BCH_T_MAX,
    parameter integer BCH_P = bnf_gls_cfg_pkg::BCH_P,
    parameter integer XOR_CTX = bnf_gls_cfg_pkg::XOR_CTX,
    parameter integer RB_PAR = bnf_gls_cfg_pkg::RB_PAR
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

  // The netlist is one configuration: every parameter given must be its value.
  localparam bit CFG_OK = NUM_CH == bnf_gls_cfg_pkg::NUM_CH &&
      DIES_PER_CH == bnf_gls_cfg_pkg::DIES_PER_CH &&
      NUM_PLANES == bnf_gls_cfg_pkg::NUM_PLANES &&
      NUM_TAGS == bnf_gls_cfg_pkg::NUM_TAGS &&
      PREFETCH == bnf_gls_cfg_pkg::PREFETCH &&
      AXI_DW == bnf_gls_cfg_pkg::AXI_DW &&
      AXI_IDW == bnf_gls_cfg_pkg::AXI_IDW &&
      AXI_AW == bnf_gls_cfg_pkg::AXI_AW &&
      NUM_BF == bnf_gls_cfg_pkg::NUM_BF &&
      CPC == bnf_gls_cfg_pkg::CPC &&
      BF_COL_PER_CYC == bnf_gls_cfg_pkg::BF_COL_PER_CYC &&
      Z_MAX == bnf_gls_cfg_pkg::Z_MAX &&
      BC_MAX == bnf_gls_cfg_pkg::BC_MAX &&
      BR_MAX == bnf_gls_cfg_pkg::BR_MAX &&
      NUM_CODES == bnf_gls_cfg_pkg::NUM_CODES &&
      BUF_SLOTS == bnf_gls_cfg_pkg::BUF_SLOTS &&
      BUF_BANKS == bnf_gls_cfg_pkg::BUF_BANKS &&
      BCH_T_MAX == bnf_gls_cfg_pkg::BCH_T_MAX &&
      BCH_P == bnf_gls_cfg_pkg::BCH_P &&
      XOR_CTX == bnf_gls_cfg_pkg::XOR_CTX &&
      RB_PAR == bnf_gls_cfg_pkg::RB_PAR;

  `BNF_ELAB_CHECK(g_chk_cfg, CFG_OK)

  bnf_top_netlist u_netlist (.*);

endmodule
