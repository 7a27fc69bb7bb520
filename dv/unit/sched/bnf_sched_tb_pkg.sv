// bnf_sched_tb_pkg: classes of the die scheduler unit testbench, one per file, and the
// configuration under test (boot-2ch when BNF_CFG_BOOT is defined, enterprise-8ch otherwise).
package bnf_sched_tb_pkg;

`ifdef BNF_CFG_BOOT
  `include "bnf_cfg_boot.vh"
  localparam string CFG_NAME = "boot";
`else
  `include "bnf_cfg_enterprise.vh"
  localparam string CFG_NAME = "enterprise";
`endif
  `include "bnf_defs.vh"

  localparam int NDIE = NUM_CH * DIES_PER_CH;
  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int SLOT_W = $clog2(BUF_SLOTS);
  localparam int CTX_W = SLOT_W;
  localparam int CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam int NRR = (NUM_TAGS / 4 > 2) ? NUM_TAGS / 4 : 2;  // re-read entries (page)

  typedef virtual bnf_sched_if #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .BUF_SLOTS  (BUF_SLOTS)
  ) sched_vif_t;

  `include "bnf_sched_model.sv"
  `include "bnf_sched_knobs.sv"
  `include "bnf_sched_cmd.sv"
  `include "bnf_sched_tags.sv"
  `include "bnf_sched_mon.sv"
  `include "bnf_sched_cmd_drv.sv"
  `include "bnf_sched_stg_drv.sv"
  `include "bnf_sched_rc_drv.sv"
  `include "bnf_sched_cs_agent.sv"
  `include "bnf_sched_test_base.sv"
  `include "bnf_sched_test_ordering.sv"
  `include "bnf_sched_test_chains.sv"
  `include "bnf_sched_test_aging.sv"
  `include "bnf_sched_test_fairness.sv"
  `include "bnf_sched_test_staging.sv"
  `include "bnf_sched_test_reread.sv"
  `include "bnf_sched_test_requeue.sv"
  `include "bnf_sched_test_reread_order.sv"
  `include "bnf_sched_test_dep.sv"
  `include "bnf_sched_test_offline.sv"
  `include "bnf_sched_test_random.sv"
  `include "bnf_sched_test_reset.sv"
  `include "bnf_sched_test_susp.sv"
  `include "bnf_sched_test_susp_cross.sv"
  `include "bnf_sched_test_susp_limit.sv"
  `include "bnf_sched_test_susp_left.sv"
  `include "bnf_sched_test_rdfirst.sv"
  `include "bnf_sched_test_pair.sv"
  `include "bnf_sched_test_cache.sv"
  `include "bnf_sched_test_pair_abort.sv"
  `include "bnf_sched_test_pair_done.sv"

endpackage
