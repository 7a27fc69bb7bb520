// bnf_hs_cfg_pkg: configuration of the host-side smoke test (bnf_top parameter values).
//
// The values come from the configuration include file; BNF_CFG_BOOT selects boot-2ch, the
// default is enterprise-8ch.
package bnf_hs_cfg_pkg;

`ifdef BNF_CFG_BOOT
  `include "bnf_cfg_boot.vh"
`else
  `include "bnf_cfg_enterprise.vh"
`endif

  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int NUM_DIES = NUM_CH * DIES_PER_CH;
  localparam int DIE_W = $clog2(NUM_DIES);
  localparam int SW = AXI_DW / 8;
`ifdef BNF_CFG_BOOT
  localparam string TEST_NAME = "host_smoke_boot";
`else
  localparam string TEST_NAME = "host_smoke";
`endif

  // Pattern byte of the DMA read region at address a.
  function automatic byte unsigned dma_rd_pat(longint a);
    return 8'(a ^ (a >> 8) ^ 8'h5C);
  endfunction

  // Data byte written at address a by the DMA write bursts.
  function automatic byte unsigned dma_wr_pat(longint a);
    return 8'((a * 7) ^ 8'hA3);
  endfunction

endpackage
