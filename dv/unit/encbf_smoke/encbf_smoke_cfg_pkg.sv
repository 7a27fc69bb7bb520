// encbf_smoke_cfg_pkg: configuration of the smoke test build: enterprise-8ch, or boot-2ch with
// BNF_CFG_BOOT (the parameter values of rtl/include/bnf_cfg_*.vh) and the derived widths.
package encbf_smoke_cfg_pkg;
  timeunit 1ns; timeprecision 1ps;

`ifdef BNF_CFG_BOOT
  `include "bnf_cfg_boot.vh"
  localparam string CFG_NAME = "boot";
`else
  `include "bnf_cfg_enterprise.vh"
  localparam string CFG_NAME = "enterprise";
`endif

  localparam int SLOT_W = $clog2(BUF_SLOTS);
  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int WPS = BC_MAX * Z_MAX / AXI_DW;  // words per slot
  localparam int WORD_W = $clog2(WPS);
  localparam int CIRC_MAX = 4;
  localparam int CTAB_COL_MAX = 4 * BC_MAX;
  localparam int IMG_WORDS = 16 + CTAB_COL_MAX + CTAB_COL_MAX + 2 * BR_MAX;
  localparam int CTAB_ADDR_LIMIT = 8192;  // ctab_wr_addr has 13 bits

  typedef bit [Z_MAX-1:0] colv_t;
  typedef bit [AXI_DW-1:0] word_t;

endpackage
