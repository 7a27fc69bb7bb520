// bnf_hs_axi_if: AXI4 master port of bnf_axi_mst, answered by the smoke test's memory model.
interface bnf_hs_axi_if
  import bnf_hs_cfg_pkg::*;
(
    input logic clk
);
  logic [AXI_IDW-1:0] awid;
  logic [ AXI_AW-1:0] awaddr;
  logic [        7:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic [        3:0] awcache;
  logic [        2:0] awprot;
  logic               awvalid;
  logic               awready;
  logic [ AXI_DW-1:0] wdata;
  logic [     SW-1:0] wstrb;
  logic               wlast;
  logic               wvalid;
  logic               wready;
  logic [AXI_IDW-1:0] bid;
  logic [        1:0] bresp;
  logic               bvalid;
  logic               bready;
  logic [AXI_IDW-1:0] arid;
  logic [ AXI_AW-1:0] araddr;
  logic [        7:0] arlen;
  logic [        2:0] arsize;
  logic [        1:0] arburst;
  logic [        3:0] arcache;
  logic [        2:0] arprot;
  logic               arvalid;
  logic               arready;
  logic [AXI_IDW-1:0] rid;
  logic [ AXI_DW-1:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;
  logic               rvalid;
  logic               rready;
endinterface
