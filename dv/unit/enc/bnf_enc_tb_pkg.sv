// Encoder unit testbench: payload field offsets of the job and done handshakes and the tests.
package bnf_enc_tb_pkg;
  import bnf_codec_tb_cfg_pkg::*;
  import bnf_model_pkg::*;
  import bnf_codec_tb_pkg::*;

  // enc_job payload: slot, code, tag
  localparam int ENC_JOB_SLOT_LSB = 0;
  localparam int ENC_JOB_CODE_LSB = ENC_JOB_SLOT_LSB + SLOT_W;
  localparam int ENC_JOB_TAG_LSB = ENC_JOB_CODE_LSB + CODE_W;
  // enc_done payload: slot, tag
  localparam int ENC_DONE_SLOT_LSB = 0;
  localparam int ENC_DONE_TAG_LSB = ENC_DONE_SLOT_LSB + SLOT_W;

  `include "bnf_enc_test_base.sv"
  `include "bnf_enc_test_random.sv"
  `include "bnf_enc_test_patterns.sv"
  `include "bnf_enc_test_cycles.sv"
  `include "bnf_enc_test_reset.sv"
  `include "bnf_enc_test_unloaded.sv"
  `include "bnf_enc_test_ctab_busy.sv"
  `include "bnf_enc_test_stress.sv"
endpackage
