// bnf_bufrcv_smoke_pkg: classes of the buffer, DMA, combiner and recovery controller smoke test.
package bnf_bufrcv_smoke_pkg;
`ifdef BNF_SMOKE_BOOT
  `include "bnf_cfg_boot.vh"
`else
  `include "bnf_cfg_enterprise.vh"
`endif
  `include "bnf_defs.vh"
  localparam int W = AXI_DW;
  localparam int SLOT_W = $clog2(BUF_SLOTS);
  localparam int WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam int INFO_WORDS = SECTOR_INFO_BYTES * 8 / W;

  typedef class bnf_sm_store;
  `include "bnf_sm_crc.sv"
  `include "bnf_sm_case.sv"
  `include "bnf_sm_store.sv"
  `include "bnf_sm_agent.sv"
  `include "bnf_sm_axi.sv"
  `include "bnf_sm_phy_job.sv"
  `include "bnf_sm_phy.sv"
  `include "bnf_sm_enc.sv"
  `include "bnf_sm_bf.sv"
  `include "bnf_sm_ms.sv"
  `include "bnf_sm_sched.sv"
  `include "bnf_sm_qm.sv"
  `include "bnf_sm_test.sv"
endpackage
