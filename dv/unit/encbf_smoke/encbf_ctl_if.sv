// encbf_ctl_if: code-table broadcast, configuration, jobs and results of the smoke test.
interface encbf_ctl_if
  import encbf_smoke_cfg_pkg::*;
(
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;
  longint unsigned                 cycle;
  logic                            rst_n;
  // code-table broadcast
  logic                            ctab_wr_valid;
  logic            [          1:0] ctab_wr_code;
  logic            [         12:0] ctab_wr_addr;
  logic            [         31:0] ctab_wr_data;
  // bit-flip configuration
  logic            [          5:0] cfg_bf_max_iter;
  logic            [         47:0] cfg_bf_thr_w;
  logic            [         11:0] cfg_bf_thr_t;
  // encoder job and done
  logic                            enc_job_valid;
  logic                            enc_job_ready;
  logic            [   SLOT_W-1:0] enc_job_slot;
  logic            [          1:0] enc_job_code;
  logic            [    TAG_W-1:0] enc_job_tag;
  logic                            enc_done_valid;
  logic                            enc_done_ready;
  logic            [   SLOT_W-1:0] enc_done_slot;
  logic            [    TAG_W-1:0] enc_done_tag;
  logic            [NUM_CODES-1:0] enc_code_busy;
  // bit-flip job and result
  logic                            bf_job_valid;
  logic                            bf_job_ready;
  logic            [   SLOT_W-1:0] bf_job_slot;
  logic            [          1:0] bf_job_code;
  logic            [   SLOT_W-1:0] bf_job_ctx;
  logic                            bf_res_valid;
  logic                            bf_res_ready;
  logic            [   SLOT_W-1:0] bf_res_ctx;
  logic                            bf_res_ok;
  logic            [          5:0] bf_res_iter;
  logic            [         15:0] bf_res_flips;
  logic            [NUM_CODES-1:0] bf_code_busy;
endinterface
