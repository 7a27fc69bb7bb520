// bnf_env_pkg: the top-level verification environment's classes, one per file.
package bnf_env_pkg;

  import bnf_tb_cfg_pkg::*;
  import bnf_model_pkg::*;
  import bnf_bch_model_pkg::*;

  `include "bnf_env_types.sv"
  `include "bnf_report.sv"
  `include "bnf_rand.sv"
  `include "bnf_cov.sv"
  `include "bnf_desc.sv"
  `include "bnf_cpl.sv"
  `include "bnf_apb_driver.sv"
  `include "bnf_axi_mem.sv"
  `include "bnf_nand_err.sv"
  `include "bnf_nand_die.sv"
  `include "bnf_phy_tap.sv"
  `include "bnf_phy_model.sv"
  `include "bnf_phy_bus_mon.sv"
  `include "bnf_firmware.sv"
  `include "bnf_tlm_pred.sv"
  `include "bnf_tlm_xor.sv"
  `include "bnf_tlm_bch.sv"
  `include "bnf_tlm_rlt.sv"
  `include "bnf_tlm_model.sv"
  `include "bnf_dec_track.sv"
  `include "bnf_tlm_errlog.sv"
  `include "bnf_tlm_abort.sv"
  `include "bnf_scoreboard.sv"
  `include "bnf_env.sv"

endpackage
