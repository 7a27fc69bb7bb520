// bnf_ms_smoke_if: every port of bnf_ldpc_ms, plus the decoding flags of its two contexts
// (observed for the edge-rate measurement window).
interface bnf_ms_smoke_if (
    input logic clk
);
  import ms_smoke_cfg_pkg::*;

  logic                 rst_n;
  logic                 ctab_wr_valid;
  logic [          1:0] ctab_wr_code;
  logic [  CTAB_AW-1:0] ctab_wr_addr;
  logic [         31:0] ctab_wr_data;
  logic [NUM_CODES-1:0] ms_code_busy;
  logic                 ms_job_valid;
  logic                 ms_job_ready;
  logic                 ms_job_soft;
  logic [   SLOT_W-1:0] ms_job_wb_slot;
  logic [          1:0] ms_job_code;
  logic [   SLOT_W-1:0] ms_job_ctx;
  logic                 sc_llr_valid;
  logic                 sc_llr_ready;
  logic [  Z_MAX*3-1:0] sc_llr_data;
  logic                 sc_llr_last;
  logic                 ms_res_valid;
  logic                 ms_res_ready;
  logic [   SLOT_W-1:0] ms_res_ctx;
  logic                 ms_res_ok;
  logic [          5:0] ms_res_iter;
  logic                 ms_wr_valid;
  logic                 ms_wr_ready;
  logic [   SLOT_W-1:0] ms_wr_slot;
  logic [   WORD_W-1:0] ms_wr_word;
  logic [   AXI_DW-1:0] ms_wr_data;
  logic [          5:0] cfg_ms_max_iter;
  logic [          2:0] cfg_ms_offset;
  logic [          6:0] cfg_ms_hard_mag;
  logic [         27:0] cfg_ms_soft_mag;
  logic                 perf_clear;
  logic [         31:0] ms_edges_used;
  logic [         31:0] ms_edges_offered;
  logic [          1:0] dbg_decoding;
  // stage I1 of the decoder: a pair waiting, and a pair issued (for the rate breakdown only)
  logic                 dbg_i1_v;
  logic                 dbg_i1_go;
endinterface
