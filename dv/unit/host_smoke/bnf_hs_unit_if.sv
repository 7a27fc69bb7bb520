// bnf_hs_unit_if: the queue manager's unit-side ports (scheduler, DMA, recovery controller),
// the DMA's AXI requester ports and the register file's codec-side ports, driven and watched by
// the smoke test's stubs.
interface bnf_hs_unit_if
  import bnf_hs_cfg_pkg::*;
(
    input logic clk
);
  // command to the scheduler
  logic                 qm_cmd_valid;
  logic                 qm_cmd_ready;
  logic [    TAG_W-1:0] qm_cmd_tag;
  logic [          1:0] qm_cmd_ring;
  logic [          3:0] qm_cmd_kind;
  logic [    DIE_W-1:0] qm_cmd_die;
  logic [         19:0] qm_cmd_row;
  logic [          2:0] qm_cmd_cw_start;
  logic [          3:0] qm_cmd_cw_cnt;
  logic [          1:0] qm_cmd_code;
  logic [          7:0] qm_cmd_faddr;
  logic [         31:0] qm_cmd_fdata;
  logic                 qm_cmd_nopair;
  logic                 qm_cmd_nocache;
  // array operation done
  logic                 sd_done_valid;
  logic                 sd_done_ready;
  logic [    TAG_W-1:0] sd_done_tag;
  logic [          7:0] sd_done_status;
  logic [         31:0] sd_done_data;
  // program staging job
  logic                 qm_h2s_valid;
  logic                 qm_h2s_ready;
  logic [    TAG_W-1:0] qm_h2s_tag;
  logic [   AXI_AW-1:0] qm_h2s_daddr;
  logic [   AXI_AW-1:0] qm_h2s_maddr;
  logic [          3:0] qm_h2s_cw_cnt;
  logic [          1:0] qm_h2s_code;
  // tag-table lookup
  logic [    TAG_W-1:0] ds_tt_tag;
  logic [   AXI_AW-1:0] qm_tt_daddr;
  logic [   AXI_AW-1:0] qm_tt_maddr;
  logic [          2:0] qm_tt_cw_start;
  logic                 qm_tt_aborted;
  // codeword report
  logic                 rc_cw_valid;
  logic                 rc_cw_ready;
  logic [    TAG_W-1:0] rc_cw_tag;
  logic [          2:0] rc_cw_cw;
  logic [          7:0] rc_cw_status;
  logic [          2:0] rc_cw_tier;
  logic [          5:0] rc_cw_iter;
  logic [         15:0] rc_cw_flips;
  logic [          3:0] rc_cw_retry;
  logic                 rc_cw_crc_err;
  // abort broadcast
  logic                 qm_abort_valid;
  logic [    TAG_W-1:0] qm_abort_tag;
  // DMA read requester (dh)
  logic                 dh_ar_valid;
  logic                 dh_ar_ready;
  logic [  AXI_IDW-1:0] dh_ar_id;
  logic [   AXI_AW-1:0] dh_ar_addr;
  logic [          7:0] dh_ar_len;
  logic                 dh_r_valid;
  logic                 dh_r_ready;
  logic [  AXI_IDW-1:0] dh_r_id;
  logic [   AXI_DW-1:0] dh_r_data;
  logic [          1:0] dh_r_resp;
  logic                 dh_r_last;
  // DMA write requester (ds)
  logic                 ds_aw_valid;
  logic                 ds_aw_ready;
  logic [  AXI_IDW-1:0] ds_aw_id;
  logic [   AXI_AW-1:0] ds_aw_addr;
  logic [          7:0] ds_aw_len;
  logic                 ds_w_valid;
  logic                 ds_w_ready;
  logic [   AXI_DW-1:0] ds_w_data;
  logic [       SW-1:0] ds_w_strb;
  logic                 ds_w_last;
  logic                 ds_b_valid;
  logic                 ds_b_ready;
  logic [  AXI_IDW-1:0] ds_b_id;
  logic [          1:0] ds_b_resp;
  // register file: codec side, counters, interrupts
  logic [NUM_CODES-1:0] code_busy;
  logic                 ctab_wr_valid;
  logic [          1:0] ctab_wr_code;
  logic [         12:0] ctab_wr_addr;
  logic [         31:0] ctab_wr_data;
  logic                 irq_cmpl;
  logic                 irq_err;
  logic [   NUM_CH-1:0] ph_perf_word;
  logic [          3:0] rc_ev_tier;
  logic                 rc_ev_uncorr;
  logic                 rg_perf_clear;
endinterface
