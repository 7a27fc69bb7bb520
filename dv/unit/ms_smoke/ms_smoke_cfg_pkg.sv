// ms_smoke_cfg_pkg: configuration of the min-sum smoke test build (bnf_cfg_boot.vh with
// +define+BNF_CFG_BOOT, else bnf_cfg_enterprise.vh) and the derived widths of the decoder ports.
package ms_smoke_cfg_pkg;

`ifdef BNF_CFG_BOOT
  `include "bnf_cfg_boot.vh"
  localparam string CFG_NAME = "boot";
`else
  `include "bnf_cfg_enterprise.vh"
  localparam string CFG_NAME = "enterprise";
`endif

  localparam int SLOT_W = $clog2(BUF_SLOTS);
  localparam int WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam int IMG_WORDS = 16 + 8 * BC_MAX + 2 * BR_MAX;
  localparam int CTAB_AW = 13;  // code-table image word address width (Codec, code-table broadcast)

endpackage
