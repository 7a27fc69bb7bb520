// bnf_axi_if: AXI4 bus between bnf_top (master) and the testbench's AXI memory model (slave).
//
// Widths are the configuration's (bnf_tb_cfg_pkg). The memory model uses the clocking block:
// its outputs change shortly after the rising edge of clk, the master's outputs are sampled
// just before it.
interface bnf_axi_if (
    input logic clk
);

  import bnf_tb_cfg_pkg::*;

  // write address
  logic [AXI_IDW-1:0] awid;
  logic [ AXI_AW-1:0] awaddr;
  logic [        7:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic [        3:0] awcache;
  logic [        2:0] awprot;
  logic               awvalid;
  logic               awready;
  // write data
  logic [ AXI_DW-1:0] wdata;
  logic [ AXI_SB-1:0] wstrb;
  logic               wlast;
  logic               wvalid;
  logic               wready;
  // write response
  logic [AXI_IDW-1:0] bid;
  logic [        1:0] bresp;
  logic               bvalid;
  logic               bready;
  // read address
  logic [AXI_IDW-1:0] arid;
  logic [ AXI_AW-1:0] araddr;
  logic [        7:0] arlen;
  logic [        2:0] arsize;
  logic [        1:0] arburst;
  logic [        3:0] arcache;
  logic [        2:0] arprot;
  logic               arvalid;
  logic               arready;
  // read data
  logic [AXI_IDW-1:0] rid;
  logic [ AXI_DW-1:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;
  logic               rvalid;
  logic               rready;

  clocking cb @(posedge clk);
    default input #1step output #0.1;
    input awid, awaddr, awlen, awsize, awburst, awcache, awprot, awvalid;
    output awready;
    input wdata, wstrb, wlast, wvalid;
    output wready;
    output bid, bresp, bvalid;
    input bready;
    input arid, araddr, arlen, arsize, arburst, arcache, arprot, arvalid;
    output arready;
    output rid, rdata, rresp, rlast, rvalid;
    input rready;
  endclocking

endinterface
