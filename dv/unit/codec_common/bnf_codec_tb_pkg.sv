// Shared classes of the codec unit testbenches (encoder, bit-flip and min-sum decoders), one
// class per file, all of the configuration selected by BNF_CFG_BOOT.
package bnf_codec_tb_pkg;
  import bnf_codec_tb_cfg_pkg::*;
  import bnf_model_pkg::*;

  import "DPI-C" function int bnf_tb_error_count();
  import "DPI-C" function void bnf_tb_error_limit(input int n);

  `include "bnf_tb_stall.sv"
  `include "bnf_tb_ws.sv"
  `include "bnf_tb_codes.sv"
  `include "bnf_tb_settings.sv"
  `include "bnf_tb_soft_channel.sv"
  `include "bnf_tb_buf_mem.sv"
  `include "bnf_tb_ctab_loader.sv"
  `include "bnf_tb_apb_driver.sv"
  `include "bnf_tb_job_driver.sv"
  `include "bnf_tb_res_monitor.sv"
  `include "bnf_tb_llr_driver.sv"
  `include "bnf_tb_test.sv"
  `include "bnf_tb_job.sv"
  `include "bnf_tb_unit_test.sv"
endpackage
