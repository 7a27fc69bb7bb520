// bnf_sched_if: every port of the die scheduler, for the unit testbench (the Interfaces page,
// "Unit-to-unit interfaces"). Per-channel ports are flattened vectors, channel c in
// [c*W +: W]. The testbench drives the inputs one time unit after the rising edge and samples
// everything at the falling edge, so a handshake seen at the falling edge happens at the next
// rising edge.
interface bnf_sched_if #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4,
    parameter int NUM_TAGS    = 64,
    parameter int BUF_SLOTS   = 128
) (
    input logic clk
);
  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int SLOT_W = $clog2(BUF_SLOTS);
  localparam int CTX_W = SLOT_W;
  localparam int DIE_W = $clog2(NUM_CH * DIES_PER_CH);
  localparam int CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam int NDIE = NUM_CH * DIES_PER_CH;

  // reset and configuration
  logic                       rst_n;
  logic                       cfg_enable;
  logic                       cfg_mp_en;
  logic                       cfg_cache_en;
  logic                       cfg_susp_en;
  logic [               15:0] cfg_pair_hold;
  logic [               15:0] cfg_age_limit;
  logic [                7:0] cfg_susp_reads;
  logic [               15:0] cfg_susp_time;
  // commands from the queue manager
  logic                       qm_cmd_valid;
  logic                       qm_cmd_ready;
  logic [          TAG_W-1:0] qm_cmd_tag;
  logic [                1:0] qm_cmd_ring;
  logic [                3:0] qm_cmd_kind;
  logic [          DIE_W-1:0] qm_cmd_die;
  logic [               19:0] qm_cmd_row;
  logic [                2:0] qm_cmd_cw_start;
  logic [                3:0] qm_cmd_cw_cnt;
  logic [                1:0] qm_cmd_code;
  logic [                7:0] qm_cmd_faddr;
  logic [               31:0] qm_cmd_fdata;
  logic                       qm_cmd_nopair;
  logic                       qm_cmd_nocache;
  // array operation done to the queue manager
  logic                       sd_done_valid;
  logic                       sd_done_ready;
  logic [          TAG_W-1:0] sd_done_tag;
  logic [                7:0] sd_done_status;
  logic [               31:0] sd_done_data;
  // staged codewords from the DMA
  logic                       dh_stg_valid;
  logic                       dh_stg_ready;
  logic [          TAG_W-1:0] dh_stg_tag;
  logic [                2:0] dh_stg_cw;
  logic [         SLOT_W-1:0] dh_stg_slot;
  logic                       dh_stg_err;
  // slots of a program that leaves without an operation, to the buffer pool
  logic                       sd_free_valid;
  logic                       sd_free_ready;
  logic [         SLOT_W-1:0] sd_free_slot;
  // re-reads from the recovery controller and their drop reports
  logic                       rc_rd_valid;
  logic                       rc_rd_ready;
  logic [          TAG_W-1:0] rc_rd_tag;
  logic [          CTX_W-1:0] rc_rd_ctx;
  logic [          DIE_W-1:0] rc_rd_die;
  logic [               19:0] rc_rd_row;
  logic [                2:0] rc_rd_cw;
  logic [                1:0] rc_rd_code;
  logic [                3:0] rc_rd_oset;
  logic                       rc_rd_soft;
  logic                       sd_rd_drop_valid;
  logic                       sd_rd_drop_ready;
  logic [          CTX_W-1:0] sd_rd_drop_ctx;
  // codeword reports of the recovery controller to the queue manager (observed by the unit)
  logic                       rc_cw_valid;
  logic                       rc_cw_ready;
  logic [          TAG_W-1:0] rc_cw_tag;
  // abort broadcast
  logic                       qm_abort_valid;
  logic [          TAG_W-1:0] qm_abort_tag;
  // die operations to the channel sequencers
  logic [         NUM_CH-1:0] sd_op_valid;
  logic [         NUM_CH-1:0] sd_op_ready;
  logic [       NUM_CH*4-1:0] sd_op_kind;
  logic [    NUM_CH*CE_W-1:0] sd_op_ce;
  logic [   NUM_CH*TAG_W-1:0] sd_op_tag;
  logic [      NUM_CH*20-1:0] sd_op_row;
  logic [       NUM_CH*3-1:0] sd_op_cw_start;
  logic [       NUM_CH*4-1:0] sd_op_cw_cnt;
  logic [       NUM_CH*2-1:0] sd_op_code;
  logic [       NUM_CH*4-1:0] sd_op_oset;
  logic [       NUM_CH*2-1:0] sd_op_nreads;
  logic [   NUM_CH*CTX_W-1:0] sd_op_rctx;
  logic [         NUM_CH-1:0] sd_op_rctx_vld;
  logic [       NUM_CH*8-1:0] sd_op_faddr;
  logic [      NUM_CH*32-1:0] sd_op_fdata;
  logic [NUM_CH*8*SLOT_W-1:0] sd_op_slots;
  logic [       NUM_CH*2-1:0] sd_op_cache;
  logic [      NUM_CH*20-1:0] sd_op_nrow;
  logic [         NUM_CH-1:0] sd_op_nrow_vld;
  logic [         NUM_CH-1:0] sd_op_mp;
  logic [   NUM_CH*TAG_W-1:0] sd_op_tag2;
  logic [      NUM_CH*20-1:0] sd_op_row2;
  logic [       NUM_CH*3-1:0] sd_op_cw_start2;
  logic [       NUM_CH*4-1:0] sd_op_cw_cnt2;
  logic [NUM_CH*8*SLOT_W-1:0] sd_op_slots2;
  logic [           NDIE-1:0] cs_ctx_busy;
  logic [           NDIE-1:0] sd_rr_wait;
  logic [           NDIE-1:0] sd_rd_wait;
  // dones from the channel sequencers
  logic [         NUM_CH-1:0] cs_done_valid;
  logic [         NUM_CH-1:0] cs_done_ready;
  logic [    NUM_CH*CE_W-1:0] cs_done_ce;
  logic [       NUM_CH*4-1:0] cs_done_kind;
  logic [   NUM_CH*TAG_W-1:0] cs_done_tag;
  logic [   NUM_CH*TAG_W-1:0] cs_done_tag2;
  logic [         NUM_CH-1:0] cs_done_mp;
  logic [       NUM_CH*8-1:0] cs_done_status;
  logic [      NUM_CH*32-1:0] cs_done_data;
  logic [         NUM_CH-1:0] cs_done_offline;
  logic [         NUM_CH-1:0] cs_done_susp_done;
  // observed inside the scheduler: the done input stage's output to the done arbiter
  logic [         NUM_CH-1:0] dbuf_valid;
  logic [         NUM_CH-1:0] dbuf_ready;
  // suspend events to the register file
  logic                       sd_perf_susp_valid;
  logic [          DIE_W-1:0] sd_perf_susp_die;
  logic                       sd_perf_susp_cross;
endinterface
