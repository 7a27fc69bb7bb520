// bnf_tb_cfg_pkg: the configuration the top-level testbench is built for, and the shared
// encodings, for the environment classes.
//
// The testbench is built once per configuration: with BNF_CFG_BOOT defined it takes the
// boot-2ch parameter values, otherwise enterprise-8ch. The harness includes the same file for
// bnf_top's parameters, so classes and DUT always agree.
package bnf_tb_cfg_pkg;

`ifdef BNF_CFG_BOOT
  `include "bnf_cfg_boot.vh"
  localparam string CFG_NAME = "boot";
`else
  `include "bnf_cfg_enterprise.vh"
  localparam string CFG_NAME = "enterprise";
`endif
  `include "bnf_defs.vh"

  localparam integer NUM_DIES = NUM_CH * DIES_PER_CH;  // global die index ch * DIES_PER_CH + ce
  localparam integer AXI_SB = AXI_DW / 8;  // bytes per AXI beat
  localparam integer AXI_SIZE = $clog2(AXI_SB);  // awsize / arsize
  localparam integer PAGE_BYTES = 18432;  // NAND page data area of the die model
  localparam integer CW_BYTES_MAX = 2304;  // longest codeword of the resident codes
  localparam integer INFO_BITS = SECTOR_INFO_BYTES * 8;  // information part of every code
  // information part of a BCH-enabled code (the Outer BCH code page, "Sector layout")
  localparam integer BCH_INFO_BITS = SECTOR_BCH_INFO_BYTES * 8;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  // Cross-die XOR parity (its page, "Notation" and "Rebuild read"): the specification's
  // stripe contexts XOR_CTX and parallel member reads RB_PAR of each configuration, which the
  // tests compare with XOR_INFO.
  localparam integer XOR_NCTX = (NUM_CH >= 8) ? 4 : 2;
  localparam integer XOR_RB_PAR = (NUM_CH >= 8) ? 8 : 2;

  // Core clock 500 MHz, PHY clocks 200 MHz (nanoseconds).
  localparam real CLK_PERIOD_NS = 2.0;
  localparam real PHY_PERIOD_NS = 5.0;

  // Register offsets used by the environment (the Registers page).
  localparam logic [15:0] R_ID = 16'h0000;
  localparam logic [15:0] R_VERSION = 16'h0004;
  localparam logic [15:0] R_CONFIG0 = 16'h0008;
  localparam logic [15:0] R_CONFIG1 = 16'h000C;
  localparam logic [15:0] R_CTRL = 16'h0010;
  localparam logic [15:0] R_RAND_SEED = 16'h0014;
  localparam logic [15:0] R_PAGE_CFG = 16'h0018;
  localparam logic [15:0] R_POOL = 16'h001C;
  localparam logic [15:0] R_SQ_BASE = 16'h0100;  // + 0x20 * ring
  localparam logic [15:0] R_SQ_STRIDE = 16'h0020;
  localparam logic [15:0] SQ_BASE_LO = 16'h00;
  localparam logic [15:0] SQ_BASE_HI = 16'h04;
  localparam logic [15:0] SQ_SIZE = 16'h08;
  localparam logic [15:0] SQ_TAIL = 16'h0C;
  localparam logic [15:0] SQ_HEAD = 16'h10;
  localparam logic [15:0] SQ_ARB = 16'h14;
  localparam logic [15:0] R_CQ_BASE_LO = 16'h0180;
  localparam logic [15:0] R_CQ_BASE_HI = 16'h0184;
  localparam logic [15:0] R_CQ_SIZE = 16'h0188;
  localparam logic [15:0] R_CQ_HEAD = 16'h018C;
  localparam logic [15:0] R_CQ_TAIL = 16'h0190;
  localparam logic [15:0] R_ABORT = 16'h01A0;
  localparam logic [15:0] R_ABORT_STATUS = 16'h01A4;
  localparam logic [15:0] R_IRQ_STATUS = 16'h0200;
  localparam logic [15:0] R_CMPL_COAL = 16'h0204;
  localparam logic [15:0] R_ERR_STATUS = 16'h0208;
  localparam logic [15:0] R_ERR_MASK = 16'h020C;
  localparam logic [15:0] R_SCHED_CTRL = 16'h0300;
  localparam logic [15:0] R_AGE_LIMIT = 16'h0304;
  localparam logic [15:0] R_SUSP_LIMIT = 16'h0308;
  localparam logic [15:0] R_TO_READ_PROG = 16'h0400;
  localparam logic [15:0] R_TO_ERASE_OTHER = 16'h0404;
  localparam logic [15:0] R_RETRY = 16'h0408;
  localparam logic [15:0] R_VENDOR_OPC = 16'h040C;
  localparam logic [15:0] R_CH_BASE = 16'h1000;  // + 0x40 * channel
  localparam logic [15:0] R_CH_STRIDE = 16'h0040;
  localparam logic [15:0] CH_TIMING0 = 16'h00;
  localparam logic [15:0] CH_TIMING1 = 16'h04;
  localparam logic [15:0] CH_TIMING2 = 16'h08;
  localparam logic [15:0] CH_CTRL = 16'h0C;
  localparam logic [15:0] R_BF_CTRL = 16'h0600;
  localparam logic [15:0] R_BF_THR_W01 = 16'h0604;
  localparam logic [15:0] R_BF_THR_W2 = 16'h0608;
  localparam logic [15:0] R_BF_THR_T = 16'h060C;
  localparam logic [15:0] R_MS_CTRL = 16'h0610;
  localparam logic [15:0] R_MS_SOFT_MAG = 16'h0614;
  localparam logic [15:0] R_SOFT_LLR = 16'h0618;
  localparam logic [15:0] R_RETRY_LADDER = 16'h061C;
  localparam logic [15:0] R_RETRY_SET = 16'h0620;  // + 4 * k
  // read-level tracking (the Read-level tracking page, "Registers (0x0E00)")
  localparam logic [15:0] R_RLT_CTRL = 16'h0E00;
  localparam logic [15:0] R_RLT_CLEAR = 16'h0E04;
  localparam logic [15:0] R_RLT_TRK_SEL = 16'h0E08;
  localparam logic [15:0] R_RLT_TRK = 16'h0E0C;
  localparam logic [15:0] R_RLT_SET = 16'h0E20;  // + 4 * k
  localparam logic [15:0] R_CTAB_SEL = 16'h0640;
  localparam logic [15:0] R_BCH_STATUS = 16'h0684;  // the Outer BCH code page, Registers
  localparam logic [15:0] R_CTAB_DATA = 16'h0644;
  localparam logic [15:0] R_CTAB_STATUS = 16'h0648;
  localparam logic [15:0] R_LOG_COUNT = 16'h0800;
  localparam logic [15:0] R_LOG_DATA0 = 16'h0804;
  localparam logic [15:0] R_PERF_CTRL = 16'h0900;
  localparam logic [15:0] R_CYCLES_LO = 16'h0904;
  localparam logic [15:0] R_PHY_WORDS = 16'h0910;  // + 4 * channel
  localparam logic [15:0] R_DEC_TIER = 16'h0948;  // + 4 * tier
  localparam logic [15:0] R_DEC_UNCORR = 16'h0958;
  localparam logic [15:0] R_DIE_ERR = 16'h0A00;  // + 4 * die
  localparam logic [15:0] R_XOR_CTRL = 16'h0D00;
  localparam logic [15:0] R_XOR_INFO = 16'h0D04;
  localparam logic [15:0] R_XOR_CTX_STATE = 16'h0D10;  // + 4 * context
  localparam logic [15:0] R_XOR_ERR_CNT = 16'h0D50;
  localparam logic [15:0] R_XOR_REB_CNT = 16'h0D54;

  // ERR_STATUS bits
  localparam integer ERRB_FETCH = 0;
  localparam integer ERRB_HOST_RD = 1;
  localparam integer ERRB_HOST_WR = 2;
  localparam integer ERRB_CPL_WR = 3;
  localparam integer ERRB_UNCORR = 4;
  localparam integer ERRB_PROG_ERASE = 5;
  localparam integer ERRB_TIMEOUT = 6;
  localparam integer ERRB_OFFLINE = 7;
  localparam integer ERRB_WR_CRC = 8;
  localparam integer ERRB_CTAB = 9;
  localparam integer ERRB_LOG_OVF = 10;
  localparam integer ERRB_INVALID = 11;

  // Code-table image layout ("LDPC codec: formats and algorithms")
  localparam integer CTAB_COL_BASE = 16;
  localparam integer CTAB_COL_MAX = 4 * BC_MAX;
  localparam integer CTAB_ROW_BASE = CTAB_COL_BASE + CTAB_COL_MAX;
  localparam integer CTAB_ROW_MAX = CTAB_COL_MAX + 2 * BR_MAX;
  localparam integer CTAB_WORDS = CTAB_ROW_BASE + CTAB_ROW_MAX;

endpackage
