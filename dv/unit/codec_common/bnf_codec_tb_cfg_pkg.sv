// Configuration of the codec unit testbenches.
//
// The parameter values of the configuration under test (boot-2ch when BNF_CFG_BOOT is defined,
// enterprise-8ch otherwise) and the widths derived from them ("LDPC codec: formats and algorithms",
// "Codec unit ports" and "Code-table image"; "Interfaces", "Buffer agent port").
package bnf_codec_tb_cfg_pkg;

`ifdef BNF_CFG_BOOT
  `include "bnf_cfg_boot.vh"
  localparam string CFG_NAME = "boot";
`else
  `include "bnf_cfg_enterprise.vh"
  localparam string CFG_NAME = "enterprise";
`endif

  localparam integer W = AXI_DW;  // buffer word width
  localparam integer WS_PER_WORD = W / 32;  // model workspace words per buffer word
  localparam integer WPS = BC_MAX * Z_MAX / AXI_DW;  // words per slot
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer WORD_W = $clog2(WPS);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer CTX_W = $clog2(BUF_SLOTS);
  localparam integer CODE_W = 2;
  localparam integer LLR_W = 3;  // {sign, mag[1:0]}

  // Code-table image word addresses
  localparam integer CTAB_COL_BASE = 16;
  localparam integer CTAB_COL_MAX = 4 * BC_MAX;
  localparam integer CTAB_ROW_MAX = CTAB_COL_MAX + 2 * BR_MAX;
  localparam integer CTAB_ROW_BASE = CTAB_COL_BASE + CTAB_COL_MAX;
  localparam integer CTAB_WORDS = CTAB_ROW_BASE + CTAB_ROW_MAX;
  // ctab_wr_addr is 13 bits ("LDPC codec: formats and algorithms", "Codec unit ports"): the
  // boot-2ch image reaches word 4,735. A unit whose port is narrower takes the low bits; the loader
  // then writes only the words that its address width reaches (bnf_tb_ctab_loader).
  localparam integer CTAB_AW = 13;

  // Clock period of the testbenches (time units); components drive at the falling edge and
  // sample SAMPLE_DLY later, so every handshake seen then happens at the next rising edge.
  localparam integer CLK_HALF = 5;
  localparam integer SAMPLE_DLY = 1;
  localparam integer CHECK_DLY = 2;

endpackage
