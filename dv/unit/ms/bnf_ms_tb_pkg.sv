// Min-sum decoder unit testbench: payload field offsets of the job and result handshakes and of
// the combiner's job, configuration-vector offsets of cfg_ms_* and cfg_soft_llr, and the tests.
package bnf_ms_tb_pkg;
  import bnf_codec_tb_cfg_pkg::*;
  import bnf_model_pkg::*;
  import bnf_codec_tb_pkg::*;

  // ms_job payload: soft, wb_slot, code, ctx
  localparam int MS_JOB_SOFT_LSB = 0;
  localparam int MS_JOB_SLOT_LSB = 1;
  localparam int MS_JOB_CODE_LSB = MS_JOB_SLOT_LSB + SLOT_W;
  localparam int MS_JOB_CTX_LSB = MS_JOB_CODE_LSB + CODE_W;
  // ms_res payload: ctx, ok, iter[5:0]
  localparam int MS_RES_CTX_LSB = 0;
  localparam int MS_RES_OK_LSB = MS_RES_CTX_LSB + CTX_W;
  localparam int MS_RES_ITER_LSB = MS_RES_OK_LSB + 1;
  localparam int MS_RES_ABORT_LSB = MS_RES_ITER_LSB + 6;
  localparam int MS_RES_LIM_LSB = MS_RES_ABORT_LSB + 1;
  localparam int MS_RES_END = MS_RES_LIM_LSB + 1;
  // sc_job payload (the combiner in front of the decoder): soft, slot0, slot1, slot2, code
  localparam int SC_JOB_SOFT_LSB = 0;
  localparam int SC_JOB_SLOT0_LSB = 1;
  localparam int SC_JOB_SLOT1_LSB = SC_JOB_SLOT0_LSB + SLOT_W;
  localparam int SC_JOB_SLOT2_LSB = SC_JOB_SLOT1_LSB + SLOT_W;
  localparam int SC_JOB_CODE_LSB = SC_JOB_SLOT2_LSB + SLOT_W;
  localparam int SC_JOB_END = SC_JOB_CODE_LSB + CODE_W;
  // ctl.cfg: cfg_ms_max_iter[5:0], cfg_ms_offset[2:0], cfg_ms_hard_mag[6:0],
  // cfg_ms_soft_mag[27:0], the combiner's cfg_soft_llr[23:0]
  localparam int MS_CFG_MAX_ITER_LSB = 0;
  localparam int MS_CFG_OFFSET_LSB = 6;
  localparam int MS_CFG_HARD_MAG_LSB = 9;
  localparam int MS_CFG_SOFT_MAG_LSB = 16;
  localparam int MS_CFG_SOFT_LLR_LSB = 44;

  `include "bnf_ms_test_base.sv"
  `include "bnf_ms_test_hard.sv"
  `include "bnf_ms_test_soft.sv"
  `include "bnf_ms_test_shared_column_early_term.sv"
  `include "bnf_ms_test_first_iter_and_limit.sv"
  `include "bnf_ms_test_back_to_back.sv"
  `include "bnf_ms_test_edge_rate.sv"
  `include "bnf_ms_test_reset.sv"
  `include "bnf_ms_test_settings.sv"
  `include "bnf_ms_test_ctab_busy.sv"
  `include "bnf_ms_test_stress.sv"
  `include "bnf_ms_test_reject.sv"
  `include "bnf_ms_test_abort.sv"
  `include "bnf_ms_test_unloaded.sv"
  `include "bnf_ms_test_sc_unloaded.sv"
  `include "bnf_ms_test_sc_window.sv"
endpackage
