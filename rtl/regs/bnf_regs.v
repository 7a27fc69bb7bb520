// bnf_regs: APB4 register file of Basalt-NFC (map in the Registers page).
//
// Function: every configuration field as a cfg_* level, doorbell and abort pulses, the code-table
//   window with its broadcast (ctab_wr_*), the 16-entry error log fed by qm_log_*, interrupt
//   coalescing and error status (bnf_regs_irq), performance and per-die counters
//   (bnf_regs_cnt).
// Handshakes: APB4 slave without wait states (pready is always 1). The setup phase decodes the
//   address and registers the read data and the error flag, so prdata and pslverr are flops in
//   the access phase; the access phase performs the write and the read side effects (popping the
//   error log on LOG_DATA3, the CYCLES snapshot on CYCLES_LO). pslverr answers a misaligned or
//   unmapped address, a write to a read-only register, and a CTAB_DATA write refused because
//   its code is busy or out of range; such a write changes nothing. pstrb selects the written
//   bytes; pprot is ignored. qm_log_ready is always 1: a record that finds the log full is
//   dropped and ERR_STATUS[10] is set.
// Latency: a cfg_* field changes the cycle after the access phase; doorbell, abort, perf_clear
//   and ctab_wr_* pulses are registered and come the cycle after the access phase.
`include "bnf_assert.vh"

module bnf_regs #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer AXI_DW      = 128,
    parameter integer NUM_BF      = 2,
    parameter integer CPC         = 2,
    parameter integer Z_MAX       = 128,
    parameter integer BC_MAX      = 144,
    parameter integer NUM_CODES   = 4,
    parameter integer BUF_SLOTS   = 128
) (
    // clock and reset
    input  wire                                  clk,
    input  wire                                  rst_n,
    // APB4 slave
    input  wire [                          15:0] paddr,
    input  wire                                  psel,
    input  wire                                  penable,
    input  wire                                  pwrite,
    input  wire [                          31:0] pwdata,
    input  wire [                           3:0] pstrb,
    // pprot is accepted and ignored: every register is open to every access type
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                          31:0] prdata,
    output wire                                  pready,
    output wire                                  pslverr,
    // interrupts
    output wire                                  irq_cmpl,
    output wire                                  irq_err,
    // global control
    output wire                                  cfg_enable,
    output wire                                  cfg_rand_en,
    output wire [                          22:0] cfg_rand_seed,
    output wire [                           3:0] cfg_cw_per_page,
    output wire [                           7:0] cfg_pool_read_min,
    input  wire [                           7:0] sts_pool_free,
    // submission rings (ring r in [r*W +: W])
    output wire [                      4*64-1:0] cfg_sq_base,
    output wire [                      4*16-1:0] cfg_sq_size,
    output wire [                      4*16-1:0] cfg_sq_tail,
    output wire [                           3:0] rg_sq_db,
    output wire [                       4*8-1:0] cfg_sq_weight,
    output wire [                       4*8-1:0] cfg_sq_tag_resv,
    input  wire [                      4*16-1:0] sts_sq_head,
    // completion ring and abort
    output wire [                          63:0] cfg_cq_base,
    output wire [                          15:0] cfg_cq_size,
    output wire [                          15:0] cfg_cq_head,
    output reg                                   rg_cq_db,
    input  wire [                          15:0] sts_cq_tail,
    input  wire                                  sts_cq_phase,
    input  wire [                          14:0] sts_cq_lost,
    output wire [                          15:0] cfg_abort_cid,
    output reg                                   rg_abort_valid,
    input  wire                                  sts_abort_busy,
    input  wire                                  sts_abort_found,
    // event pulses from the queue manager
    input  wire                                  ev_cmpl,
    input  wire                                  ev_fetch_err,
    input  wire                                  ev_host_rd_err,
    input  wire                                  ev_host_wr_err,
    input  wire                                  ev_cpl_wr_err,
    input  wire                                  ev_uncorr,
    input  wire                                  ev_pe_fail,
    input  wire                                  ev_timeout,
    input  wire                                  ev_die_offline,
    input  wire                                  ev_wcrc_err,
    input  wire                                  ev_invalid,
    // scheduler
    output wire                                  cfg_mp_en,
    output wire                                  cfg_cache_en,
    output wire                                  cfg_susp_en,
    output wire [                          15:0] cfg_age_limit,
    output wire [                           7:0] cfg_susp_reads,
    output wire [                          15:0] cfg_susp_time,
    // flash global
    output wire [                          15:0] cfg_to_read,
    output wire [                          15:0] cfg_to_prog,
    output wire [                          15:0] cfg_to_erase,
    output wire [                          15:0] cfg_to_other,
    output wire [                           3:0] cfg_retry_max,
    output wire [                           7:0] cfg_opc_suspend,
    output wire [                           7:0] cfg_opc_resume,
    output wire [                           7:0] cfg_feat_read_offset,
    output wire [                           2:0] cfg_stat_susp_bit,
    // flash per channel (channel c in [c*W +: W])
    output wire [                  NUM_CH*8-1:0] cfg_t_wb,
    output wire [                  NUM_CH*8-1:0] cfg_t_whr,
    output wire [                  NUM_CH*8-1:0] cfg_t_adl,
    output wire [                  NUM_CH*8-1:0] cfg_t_ccs,
    output wire [                  NUM_CH*8-1:0] cfg_t_rhw,
    output wire [                  NUM_CH*8-1:0] cfg_t_rr,
    output wire [                 NUM_CH*16-1:0] cfg_t_feat,
    output wire [                 NUM_CH*16-1:0] cfg_t_rst,
    output wire [                 NUM_CH*16-1:0] cfg_t_susp,
    output wire [                    NUM_CH-1:0] cfg_poll_mode,
    output wire [                 NUM_CH*16-1:0] cfg_poll_interval,
    // codec
    output wire [                           5:0] cfg_bf_max_iter,
    output wire [                          47:0] cfg_bf_thr_w,
    output wire [                          11:0] cfg_bf_thr_t,
    output wire [                           5:0] cfg_ms_max_iter,
    output wire [                           2:0] cfg_ms_offset,
    output wire [                           6:0] cfg_ms_hard_mag,
    output wire [                          27:0] cfg_ms_soft_mag,
    output wire [                          23:0] cfg_soft_llr,
    output wire [                           3:0] cfg_retry_steps,
    output wire [                          11:0] cfg_soft_set,
    output wire [                      8*32-1:0] cfg_retry_set,
    // code-table broadcast
    output wire                                  ctab_wr_valid,
    output wire [                           1:0] ctab_wr_code,
    output wire [                          12:0] ctab_wr_addr,
    output wire [                          31:0] ctab_wr_data,
    input  wire [                 NUM_CODES-1:0] code_busy,
    output wire [                 NUM_CODES-1:0] rg_code_loaded,
    // error log
    input  wire                                  qm_log_valid,
    output wire                                  qm_log_ready,
    // bits [127:96] (time stamp) are filled here from the cycle counter
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                         127:0] qm_log_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // counters
    output reg                                   rg_perf_clear,
    input  wire [                    NUM_CH-1:0] ph_perf_word,
    input  wire [                          31:0] ms_edges_used,
    input  wire [                          31:0] ms_edges_offered,
    input  wire [                           3:0] rc_ev_tier,
    input  wire                                  rc_ev_uncorr,
    input  wire                                  qm_cnt_valid,
    input  wire [$clog2(NUM_CH*DIES_PER_CH)-1:0] qm_cnt_die,
    input  wire [                           1:0] qm_cnt_kind
);

  // Register byte offsets (the Registers page)
  localparam [15:0] A_ID = 16'h0000;
  localparam [15:0] A_VERSION = 16'h0004;
  localparam [15:0] A_CONFIG0 = 16'h0008;
  localparam [15:0] A_CONFIG1 = 16'h000C;
  localparam [15:0] A_CTRL = 16'h0010;
  localparam [15:0] A_RAND_SEED = 16'h0014;
  localparam [15:0] A_PAGE_CFG = 16'h0018;
  localparam [15:0] A_POOL = 16'h001C;
  localparam [15:0] A_SQ_BASE = 16'h0100;  // ring r at A_SQ_BASE + A_SQ_STRIDE * r
  localparam [15:0] A_SQ_STRIDE = 16'h0020;
  localparam [15:0] A_SQ_BASE_LO = 16'h0000;  // offsets within a ring
  localparam [15:0] A_SQ_BASE_HI = 16'h0004;
  localparam [15:0] A_SQ_SIZE = 16'h0008;
  localparam [15:0] A_SQ_TAIL = 16'h000C;
  localparam [15:0] A_SQ_HEAD = 16'h0010;
  localparam [15:0] A_SQ_ARB = 16'h0014;
  localparam [15:0] A_CQ_BASE_LO = 16'h0180;
  localparam [15:0] A_CQ_BASE_HI = 16'h0184;
  localparam [15:0] A_CQ_SIZE = 16'h0188;
  localparam [15:0] A_CQ_HEAD = 16'h018C;
  localparam [15:0] A_CQ_TAIL = 16'h0190;
  localparam [15:0] A_ABORT = 16'h01A0;
  localparam [15:0] A_ABORT_STATUS = 16'h01A4;
  localparam [15:0] A_IRQ_STATUS = 16'h0200;
  localparam [15:0] A_CMPL_COAL = 16'h0204;
  localparam [15:0] A_ERR_STATUS = 16'h0208;
  localparam [15:0] A_ERR_MASK = 16'h020C;
  localparam [15:0] A_SCHED_CTRL = 16'h0300;
  localparam [15:0] A_AGE_LIMIT = 16'h0304;
  localparam [15:0] A_SUSP_LIMIT = 16'h0308;
  localparam [15:0] A_TO_READ_PROG = 16'h0400;
  localparam [15:0] A_TO_ERASE_OTHER = 16'h0404;
  localparam [15:0] A_RETRY = 16'h0408;
  localparam [15:0] A_VENDOR_OPC = 16'h040C;
  localparam [15:0] A_LOG_COUNT = 16'h0800;
  localparam [15:0] A_LOG_DATA0 = 16'h0804;
  localparam [15:0] A_LOG_DATA1 = 16'h0808;
  localparam [15:0] A_LOG_DATA2 = 16'h080C;
  localparam [15:0] A_LOG_DATA3 = 16'h0810;
  localparam [15:0] A_PERF_CTRL = 16'h0900;
  localparam [15:0] A_CYCLES_LO = 16'h0904;
  localparam integer NUM_RINGS = 4;
  localparam integer ERR_BITS = 12;
  localparam integer LOG_DEPTH = 16;
  localparam [31:0] ID_VALUE = 32'h424E_4643;
  localparam [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam [31:0] CONFIG0_VALUE = {
    CPC[3:0], NUM_BF[3:0], AXI_DW[10:3], NUM_TAGS[7:0], DIES_PER_CH[3:0], NUM_CH[3:0]
  };
  localparam [31:0] CONFIG1_VALUE = {BUF_SLOTS[9:2], BC_MAX[11:0], NUM_CODES[3:0], Z_MAX[7:0]};
  // Reset values (the Registers page; decoder defaults as in the LDPC codec page)
  localparam [7:0] RST_POOL_MIN = BUF_SLOTS[9:2];
  localparam [7:0] RST_TAG_RESV0 = NUM_TAGS[10:3];

  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 1 && NUM_CH <= 8)
  `BNF_ELAB_CHECK(g_chk_dies, NUM_CH * DIES_PER_CH >= 2 && NUM_CH * DIES_PER_CH <= 64)
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 4 && BUF_SLOTS <= 1023)

  // ---------------------------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------------------------
  wire        ap_setup;
  wire        ap_access;
  reg         ap_err_q;
  reg  [31:0] ap_rdata_q;
  reg         ap_wen_q;
  reg         ap_ren_q;
  reg         ap_refuse_q;
  reg  [15:0] ap_addr_q;
  wire        ap_misalign;
  wire        ap_refuse;
  wire        ap_err_nxt;
  wire        ap_wr;
  wire        ap_rd;
  wire [31:0] ap_wmask;

  reg         rd_hit;
  reg         rd_ro;
  reg  [31:0] rd_word;
  wire        cn_hit;
  wire [31:0] cn_data;
  wire        ch_hit;
  wire [31:0] ch_data;
  wire        cd_hit;
  wire        cd_ro;
  wire [31:0] cd_data;

  assign ap_setup    = psel && !penable;
  assign ap_access   = psel && penable;
  assign ap_misalign = (paddr[1:0] != 2'b00);

  // ---------------------------------------------------------------------------------------------
  // Register storage
  // ---------------------------------------------------------------------------------------------
  reg                        rg_enable_q;
  reg                        rg_rand_en_q;
  reg  [               22:0] rg_rand_seed_q;
  reg  [                3:0] rg_cw_per_page_q;
  reg  [                7:0] rg_pool_min_q;
  wire [   NUM_RINGS*64-1:0] rg_sq_base_q;
  wire [   NUM_RINGS*16-1:0] rg_sq_size_q;
  wire [   NUM_RINGS*16-1:0] rg_sq_tail_q;
  wire [    NUM_RINGS*8-1:0] rg_sq_weight_q;
  wire [    NUM_RINGS*8-1:0] rg_sq_resv_q;
  reg  [               63:0] rg_cq_base_q;
  reg  [               15:0] rg_cq_size_q;
  reg  [               15:0] rg_cq_head_q;
  reg  [               15:0] rg_abort_cid_q;
  reg  [                7:0] rg_coal_count_q;
  reg  [               15:0] rg_coal_timeout_q;
  reg  [       ERR_BITS-1:0] rg_err_mask_q;
  reg                        rg_mp_en_q;
  reg                        rg_cache_en_q;
  reg                        rg_susp_en_q;
  reg  [               15:0] rg_age_limit_q;
  reg  [                7:0] rg_susp_reads_q;
  reg  [               15:0] rg_susp_time_q;
  reg  [               15:0] rg_to_read_q;
  reg  [               15:0] rg_to_prog_q;
  reg  [               15:0] rg_to_erase_q;
  reg  [               15:0] rg_to_other_q;
  reg  [                3:0] rg_retry_max_q;
  reg  [                7:0] rg_opc_susp_q;
  reg  [                7:0] rg_opc_resume_q;
  reg  [                7:0] rg_feat_roff_q;
  reg  [                2:0] rg_stat_susp_q;


  // ---------------------------------------------------------------------------------------------
  // Setup phase: decode, read data, error
  // ---------------------------------------------------------------------------------------------
  wire [       ERR_BITS-1:0] iq_err_status;
  wire                       iq_irq_pending;
  wire                       lg_rd_valid;
  wire [              127:0] lg_rd_data;
  wire [$clog2(LOG_DEPTH):0] lg_count;

  // Read value, hit and read-only flag of the addressed register.
  always @* begin : p_loop1
    integer i;
    rd_hit  = 1'b1;
    rd_ro   = 1'b0;
    rd_word = 32'd0;
    case ({
      paddr[15:2], 2'b00
    })
      A_ID: begin
        rd_ro   = 1'b1;
        rd_word = ID_VALUE;
      end
      A_VERSION: begin
        rd_ro   = 1'b1;
        rd_word = VERSION_VALUE;
      end
      A_CONFIG0: begin
        rd_ro   = 1'b1;
        rd_word = CONFIG0_VALUE;
      end
      A_CONFIG1: begin
        rd_ro   = 1'b1;
        rd_word = CONFIG1_VALUE;
      end
      A_CTRL: rd_word = {30'd0, rg_rand_en_q, rg_enable_q};
      A_RAND_SEED: rd_word = {9'd0, rg_rand_seed_q};
      A_PAGE_CFG: rd_word = {28'd0, rg_cw_per_page_q};
      A_POOL: rd_word = {8'd0, sts_pool_free, 8'd0, rg_pool_min_q};
      A_CQ_BASE_LO: rd_word = rg_cq_base_q[31:0];
      A_CQ_BASE_HI: rd_word = rg_cq_base_q[63:32];
      A_CQ_SIZE: rd_word = {16'd0, rg_cq_size_q};
      A_CQ_HEAD: rd_word = {16'd0, rg_cq_head_q};
      A_CQ_TAIL: begin
        rd_ro   = 1'b1;
        rd_word = {sts_cq_lost, sts_cq_phase, sts_cq_tail};
      end
      A_ABORT: rd_word = 32'd0;
      A_ABORT_STATUS: begin
        rd_ro   = 1'b1;
        rd_word = {30'd0, sts_abort_found, sts_abort_busy};
      end
      A_IRQ_STATUS: rd_word = {31'd0, iq_irq_pending};
      A_CMPL_COAL: rd_word = {rg_coal_timeout_q, 8'd0, rg_coal_count_q};
      A_ERR_STATUS: rd_word = {{(32 - ERR_BITS) {1'b0}}, iq_err_status};
      A_ERR_MASK: rd_word = {{(32 - ERR_BITS) {1'b0}}, rg_err_mask_q};
      A_SCHED_CTRL: rd_word = {29'd0, rg_susp_en_q, rg_cache_en_q, rg_mp_en_q};
      A_AGE_LIMIT: rd_word = {16'd0, rg_age_limit_q};
      A_SUSP_LIMIT: rd_word = {rg_susp_time_q, 8'd0, rg_susp_reads_q};
      A_TO_READ_PROG: rd_word = {rg_to_prog_q, rg_to_read_q};
      A_TO_ERASE_OTHER: rd_word = {rg_to_other_q, rg_to_erase_q};
      A_RETRY: rd_word = {28'd0, rg_retry_max_q};
      A_VENDOR_OPC:
      rd_word = {5'd0, rg_stat_susp_q, rg_feat_roff_q, rg_opc_resume_q, rg_opc_susp_q};
      A_LOG_COUNT: begin
        rd_ro   = 1'b1;
        rd_word = {{(31 - $clog2(LOG_DEPTH)) {1'b0}}, lg_count};
      end
      A_LOG_DATA0: begin
        rd_ro   = 1'b1;
        rd_word = lg_rd_valid ? lg_rd_data[31:0] : 32'd0;
      end
      A_LOG_DATA1: begin
        rd_ro   = 1'b1;
        rd_word = lg_rd_valid ? lg_rd_data[63:32] : 32'd0;
      end
      A_LOG_DATA2: begin
        rd_ro   = 1'b1;
        rd_word = lg_rd_valid ? lg_rd_data[95:64] : 32'd0;
      end
      A_LOG_DATA3: begin
        rd_ro   = 1'b1;
        rd_word = lg_rd_valid ? lg_rd_data[127:96] : 32'd0;
      end
      A_PERF_CTRL: rd_word = 32'd0;
      // Counters, channel timing, codec: each block decodes its own offsets.
      default: begin
        rd_hit  = cn_hit || ch_hit || cd_hit;
        rd_ro   = cn_hit || (cd_hit && cd_ro);
        rd_word = cn_data | ch_data | cd_data;
      end
    endcase
    // Submission rings
    for (i = 0; i < NUM_RINGS; i = i + 1) begin
      if ({paddr[15:2], 2'b00} == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_BASE_LO) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b0;
        rd_word = rg_sq_base_q[i*64+:32];
      end
      if ({paddr[15:2], 2'b00} == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_BASE_HI) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b0;
        rd_word = rg_sq_base_q[i*64+32+:32];
      end
      if ({paddr[15:2], 2'b00} == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_SIZE) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b0;
        rd_word = {16'd0, rg_sq_size_q[i*16+:16]};
      end
      if ({paddr[15:2], 2'b00} == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_TAIL) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b0;
        rd_word = {16'd0, rg_sq_tail_q[i*16+:16]};
      end
      if ({paddr[15:2], 2'b00} == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_HEAD) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b1;
        rd_word = {16'd0, sts_sq_head[i*16+:16]};
      end
      if ({paddr[15:2], 2'b00} == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_ARB) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b0;
        rd_word = {8'd0, rg_sq_resv_q[i*8+:8], 8'd0, rg_sq_weight_q[i*8+:8]};
      end
    end
  end

  // A refused CTAB_DATA write (its code busy or out of range) is an error like the others.
  assign ap_err_nxt = ap_misalign || !rd_hit || (pwrite && rd_ro) || ap_refuse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_err_q    <= 1'b0;
      ap_wen_q    <= 1'b0;
      ap_ren_q    <= 1'b0;
      ap_refuse_q <= 1'b0;
    end else begin
      ap_err_q    <= ap_setup && ap_err_nxt;
      ap_wen_q    <= ap_setup && pwrite && !ap_err_nxt;
      ap_ren_q    <= ap_setup && !pwrite && !ap_err_nxt;
      ap_refuse_q <= ap_setup && ap_refuse;
    end
  end

  // Read data and address of the transfer: datapath registers loaded in the setup phase.
  always @(posedge clk) begin
    if (ap_setup) begin
      ap_rdata_q <= (pwrite || ap_err_nxt) ? 32'd0 : rd_word;
      ap_addr_q  <= {paddr[15:2], 2'b00};
    end
  end

  assign prdata  = ap_rdata_q;
  assign pready  = 1'b1;
  assign pslverr = ap_err_q;

  // ---------------------------------------------------------------------------------------------
  // Access phase: writes
  // ---------------------------------------------------------------------------------------------
  assign ap_wr    = ap_wen_q && ap_access;
  assign ap_rd    = ap_ren_q && ap_access;
  assign ap_wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Byte-strobed merge of the written word into the current value of a register.
  function automatic [31:0] f_merge(input [31:0] cur, input [31:0] wdata, input [31:0] wmask);
    begin
      f_merge = (cur & ~wmask) | (wdata & wmask);
    end
  endfunction

  // Merged words are whole register images; only their field bits are stored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] wm_ctrl;
  wire [31:0] wm_seed;
  wire [31:0] wm_page;
  wire [31:0] wm_pool;
  wire [31:0] wm_cq_lo;
  wire [31:0] wm_cq_hi;
  wire [31:0] wm_cq_size;
  wire [31:0] wm_cq_head;
  wire [31:0] wm_abort;
  wire [31:0] wm_coal;
  wire [31:0] wm_err_mask;
  wire [31:0] wm_sched;
  wire [31:0] wm_age;
  wire [31:0] wm_susp;
  wire [31:0] wm_to_rp;
  wire [31:0] wm_to_eo;
  wire [31:0] wm_retry;
  wire [31:0] wm_vendor;
  wire [31:0] wm_w1c;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wm_ctrl = f_merge({30'd0, rg_rand_en_q, rg_enable_q}, pwdata, ap_wmask);
  assign wm_seed = f_merge({9'd0, rg_rand_seed_q}, pwdata, ap_wmask);
  assign wm_page = f_merge({28'd0, rg_cw_per_page_q}, pwdata, ap_wmask);
  assign wm_pool = f_merge({24'd0, rg_pool_min_q}, pwdata, ap_wmask);
  assign wm_cq_lo = f_merge(rg_cq_base_q[31:0], pwdata, ap_wmask);
  assign wm_cq_hi = f_merge(rg_cq_base_q[63:32], pwdata, ap_wmask);
  assign wm_cq_size = f_merge({16'd0, rg_cq_size_q}, pwdata, ap_wmask);
  assign wm_cq_head = f_merge({16'd0, rg_cq_head_q}, pwdata, ap_wmask);
  assign wm_abort = f_merge({16'd0, rg_abort_cid_q}, pwdata, ap_wmask);
  assign wm_coal = f_merge({rg_coal_timeout_q, 8'd0, rg_coal_count_q}, pwdata, ap_wmask);
  assign wm_err_mask = f_merge({{(32 - ERR_BITS) {1'b0}}, rg_err_mask_q}, pwdata, ap_wmask);
  assign wm_sched = f_merge({29'd0, rg_susp_en_q, rg_cache_en_q, rg_mp_en_q}, pwdata, ap_wmask);
  assign wm_age = f_merge({16'd0, rg_age_limit_q}, pwdata, ap_wmask);
  assign wm_susp = f_merge({rg_susp_time_q, 8'd0, rg_susp_reads_q}, pwdata, ap_wmask);
  assign wm_to_rp = f_merge({rg_to_prog_q, rg_to_read_q}, pwdata, ap_wmask);
  assign wm_to_eo = f_merge({rg_to_other_q, rg_to_erase_q}, pwdata, ap_wmask);
  assign wm_retry = f_merge({28'd0, rg_retry_max_q}, pwdata, ap_wmask);
  assign wm_vendor = f_merge(
      {5'd0, rg_stat_susp_q, rg_feat_roff_q, rg_opc_resume_q, rg_opc_susp_q}, pwdata, ap_wmask
  );
  // Write-only and write-one-to-clear registers: unstrobed bytes read as zero.
  assign wm_w1c = pwdata & ap_wmask;

  // Global, ring and completion-ring registers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_enable_q      <= 1'b0;
      rg_rand_en_q     <= 1'b1;
      rg_rand_seed_q   <= 23'h5A5A5A;
      rg_cw_per_page_q <= 4'd8;
      rg_pool_min_q    <= RST_POOL_MIN;
      rg_cq_base_q     <= 64'd0;
      rg_cq_size_q     <= 16'd0;
      rg_cq_head_q     <= 16'd0;
      rg_abort_cid_q   <= 16'd0;
    end else if (ap_wr) begin
      case (ap_addr_q)
        A_CTRL: begin
          rg_enable_q  <= wm_ctrl[0];
          rg_rand_en_q <= wm_ctrl[1];
        end
        A_RAND_SEED: rg_rand_seed_q <= wm_seed[22:0];
        A_PAGE_CFG: rg_cw_per_page_q <= wm_page[3:0];
        A_POOL: rg_pool_min_q <= wm_pool[7:0];
        A_CQ_BASE_LO: rg_cq_base_q[31:0] <= wm_cq_lo;
        A_CQ_BASE_HI: rg_cq_base_q[63:32] <= wm_cq_hi;
        A_CQ_SIZE: rg_cq_size_q <= wm_cq_size[15:0];
        A_CQ_HEAD: rg_cq_head_q <= wm_cq_head[15:0];
        A_ABORT: rg_abort_cid_q <= wm_abort[15:0];
        default: begin
        end
      endcase
    end
  end

  // Submission ring registers, one set per ring.
  genvar gr;
  generate
    for (gr = 0; gr < NUM_RINGS; gr = gr + 1) begin : g_ring
      localparam [15:0] RING_A = A_SQ_BASE + A_SQ_STRIDE * gr;
      localparam [7:0] RST_WEIGHT = (gr == 0) ? 8'd8 : 8'd2;
      localparam [7:0] RST_RESV = (gr == 0) ? RST_TAG_RESV0 : 8'd0;
      reg  [63:0] base_q;
      reg  [15:0] size_q;
      reg  [15:0] tail_q;
      reg  [ 7:0] weight_q;
      reg  [ 7:0] resv_q;
      reg         db_q;
      // Merged register images; only their field bits are stored.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] size_m;
      wire [31:0] tail_m;
      wire [31:0] arb_m;
      /* verilator lint_on UNUSEDSIGNAL */

      assign size_m = f_merge({16'd0, size_q}, pwdata, ap_wmask);
      assign tail_m = f_merge({16'd0, tail_q}, pwdata, ap_wmask);
      assign arb_m  = f_merge({8'd0, resv_q, 8'd0, weight_q}, pwdata, ap_wmask);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          base_q   <= 64'd0;
          size_q   <= 16'd0;
          tail_q   <= 16'd0;
          weight_q <= RST_WEIGHT;
          resv_q   <= RST_RESV;
        end else if (ap_wr) begin
          case (ap_addr_q)
            RING_A + A_SQ_BASE_LO: base_q[31:0] <= f_merge(base_q[31:0], pwdata, ap_wmask);
            RING_A + A_SQ_BASE_HI: base_q[63:32] <= f_merge(base_q[63:32], pwdata, ap_wmask);
            RING_A + A_SQ_SIZE: size_q <= size_m[15:0];
            RING_A + A_SQ_TAIL: tail_q <= tail_m[15:0];
            RING_A + A_SQ_ARB: begin
              weight_q <= arb_m[7:0];
              resv_q   <= arb_m[23:16];
            end
            default: begin
            end
          endcase
        end
      end

      // Doorbell pulse the cycle after the tail write.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          db_q <= 1'b0;
        end else begin
          db_q <= ap_wr && (ap_addr_q == RING_A + A_SQ_TAIL);
        end
      end

      assign rg_sq_base_q[gr*64+:64] = base_q;
      assign rg_sq_size_q[gr*16+:16] = size_q;
      assign rg_sq_tail_q[gr*16+:16] = tail_q;
      assign rg_sq_weight_q[gr*8+:8] = weight_q;
      assign rg_sq_resv_q[gr*8+:8]   = resv_q;
      assign rg_sq_db[gr]            = db_q;
    end
  endgenerate

  // Interrupt, scheduler and flash global registers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_coal_count_q   <= 8'd1;
      rg_coal_timeout_q <= 16'd0;
      rg_err_mask_q     <= {ERR_BITS{1'b0}};
      rg_mp_en_q        <= 1'b1;
      rg_cache_en_q     <= 1'b1;
      rg_susp_en_q      <= 1'b1;
      rg_age_limit_q    <= 16'd2048;
      rg_susp_reads_q   <= 8'd8;
      rg_susp_time_q    <= 16'd1024;
      rg_to_read_q      <= 16'd64;
      rg_to_prog_q      <= 16'd1024;
      rg_to_erase_q     <= 16'd4096;
      rg_to_other_q     <= 16'd64;
      rg_retry_max_q    <= 4'd2;
      rg_opc_susp_q     <= 8'h84;
      rg_opc_resume_q   <= 8'hD2;
      rg_feat_roff_q    <= 8'h89;
      rg_stat_susp_q    <= 3'd2;
    end else if (ap_wr) begin
      case (ap_addr_q)
        A_CMPL_COAL: begin
          rg_coal_count_q   <= wm_coal[7:0];
          rg_coal_timeout_q <= wm_coal[31:16];
        end
        A_ERR_MASK: rg_err_mask_q <= wm_err_mask[ERR_BITS-1:0];
        A_SCHED_CTRL: begin
          rg_mp_en_q    <= wm_sched[0];
          rg_cache_en_q <= wm_sched[1];
          rg_susp_en_q  <= wm_sched[2];
        end
        A_AGE_LIMIT: rg_age_limit_q <= wm_age[15:0];
        A_SUSP_LIMIT: begin
          rg_susp_reads_q <= wm_susp[7:0];
          rg_susp_time_q  <= wm_susp[31:16];
        end
        A_TO_READ_PROG: begin
          rg_to_read_q <= wm_to_rp[15:0];
          rg_to_prog_q <= wm_to_rp[31:16];
        end
        A_TO_ERASE_OTHER: begin
          rg_to_erase_q <= wm_to_eo[15:0];
          rg_to_other_q <= wm_to_eo[31:16];
        end
        A_RETRY: rg_retry_max_q <= wm_retry[3:0];
        A_VENDOR_OPC: begin
          rg_opc_susp_q   <= wm_vendor[7:0];
          rg_opc_resume_q <= wm_vendor[15:8];
          rg_feat_roff_q  <= wm_vendor[23:16];
          rg_stat_susp_q  <= wm_vendor[26:24];
        end
        default: begin
        end
      endcase
    end
  end

  // Registered pulses: completion doorbell, abort, perf_clear (ring doorbells in g_ring).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_cq_db       <= 1'b0;
      rg_abort_valid <= 1'b0;
      rg_perf_clear  <= 1'b0;
    end else begin
      rg_cq_db       <= ap_wr && (ap_addr_q == A_CQ_HEAD);
      rg_abort_valid <= ap_wr && (ap_addr_q == A_ABORT);
      rg_perf_clear  <= ap_wr && (ap_addr_q == A_PERF_CTRL) && pstrb[0] && pwdata[0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------------------------
  wire        lg_wr_ready;
  wire        lg_push;
  wire        lg_pop;
  wire        lg_overflow;
  wire [31:0] cn_cycles_lo;

  assign lg_push      = qm_log_valid && lg_wr_ready;
  assign lg_overflow  = qm_log_valid && !lg_wr_ready;
  assign lg_pop       = ap_rd && (ap_addr_q == A_LOG_DATA3) && lg_rd_valid;
  assign qm_log_ready = 1'b1;

  // The time stamp field [127:96] is filled here from the cycle counter.
  bnf_fifo_sync #(
      .WIDTH(128),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(lg_push),
      .wr_ready(lg_wr_ready),
      .wr_data ({cn_cycles_lo, qm_log_data[95:0]}),
      .rd_valid(lg_rd_valid),
      .rd_ready(lg_pop),
      .rd_data (lg_rd_data),
      .count   (lg_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupts and error status
  // ---------------------------------------------------------------------------------------------
  wire [ERR_BITS-1:0] iq_err_set;
  wire [ERR_BITS-1:0] iq_err_clr;
  wire                iq_irq_clr;

  assign iq_err_set = {
    ev_invalid,
    lg_overflow,
    ap_refuse_q && ap_access,
    ev_wcrc_err,
    ev_die_offline,
    ev_timeout,
    ev_pe_fail,
    ev_uncorr,
    ev_cpl_wr_err,
    ev_host_wr_err,
    ev_host_rd_err,
    ev_fetch_err
  };
  assign iq_err_clr = (ap_wr && ap_addr_q == A_ERR_STATUS) ? wm_w1c[ERR_BITS-1:0] :
      {ERR_BITS{1'b0}};
  assign iq_irq_clr = ap_wr && (ap_addr_q == A_IRQ_STATUS) && wm_w1c[0];

  bnf_regs_irq #(
      .ERR_BITS(ERR_BITS)
  ) u_irq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ev_cmpl         (ev_cmpl),
      .cfg_coal_count  (rg_coal_count_q),
      .cfg_coal_timeout(rg_coal_timeout_q),
      .irq_clr         (iq_irq_clr),
      .irq_pending     (iq_irq_pending),
      .err_set         (iq_err_set),
      .err_clr         (iq_err_clr),
      .cfg_err_mask    (rg_err_mask_q),
      .err_status      (iq_err_status),
      .irq_cmpl        (irq_cmpl),
      .irq_err         (irq_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------------
  bnf_regs_cnt #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH)
  ) u_cnt (
      .clk             (clk),
      .rst_n           (rst_n),
      .perf_clear      (rg_perf_clear),
      .ph_perf_word    (ph_perf_word),
      .ms_edges_used   (ms_edges_used),
      .ms_edges_offered(ms_edges_offered),
      .rc_ev_tier      (rc_ev_tier),
      .rc_ev_uncorr    (rc_ev_uncorr),
      .qm_cnt_valid    (qm_cnt_valid),
      .qm_cnt_die      (qm_cnt_die),
      .qm_cnt_kind     (qm_cnt_kind),
      .rd_addr         ({paddr[15:2], 2'b00}),
      .rd_lo_strobe    (ap_rd && (ap_addr_q == A_CYCLES_LO)),
      .rd_hit          (cn_hit),
      .rd_data         (cn_data),
      .cycles_lo       (cn_cycles_lo)
  );

  // ---------------------------------------------------------------------------------------------
  // Channel timing and codec register blocks
  // ---------------------------------------------------------------------------------------------
  bnf_regs_chan #(
      .NUM_CH(NUM_CH)
  ) u_chan (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr               (ap_wr),
      .wr_addr          (ap_addr_q),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .rd_addr          ({paddr[15:2], 2'b00}),
      .rd_hit           (ch_hit),
      .rd_data          (ch_data),
      .cfg_t_wb         (cfg_t_wb),
      .cfg_t_whr        (cfg_t_whr),
      .cfg_t_adl        (cfg_t_adl),
      .cfg_t_ccs        (cfg_t_ccs),
      .cfg_t_rhw        (cfg_t_rhw),
      .cfg_t_rr         (cfg_t_rr),
      .cfg_t_feat       (cfg_t_feat),
      .cfg_t_rst        (cfg_t_rst),
      .cfg_t_susp       (cfg_t_susp),
      .cfg_poll_mode    (cfg_poll_mode),
      .cfg_poll_interval(cfg_poll_interval)
  );

  bnf_regs_codec #(
      .NUM_CODES(NUM_CODES)
  ) u_codec (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr             (ap_wr),
      .wr_addr        (ap_addr_q),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .rd_addr        ({paddr[15:2], 2'b00}),
      .rd_write       (pwrite),
      .rd_hit         (cd_hit),
      .rd_ro          (cd_ro),
      .rd_data        (cd_data),
      .ct_refuse      (ap_refuse),
      .cfg_bf_max_iter(cfg_bf_max_iter),
      .cfg_bf_thr_w   (cfg_bf_thr_w),
      .cfg_bf_thr_t   (cfg_bf_thr_t),
      .cfg_ms_max_iter(cfg_ms_max_iter),
      .cfg_ms_offset  (cfg_ms_offset),
      .cfg_ms_hard_mag(cfg_ms_hard_mag),
      .cfg_ms_soft_mag(cfg_ms_soft_mag),
      .cfg_soft_llr   (cfg_soft_llr),
      .cfg_retry_steps(cfg_retry_steps),
      .cfg_soft_set   (cfg_soft_set),
      .cfg_retry_set  (cfg_retry_set),
      .ctab_wr_valid  (ctab_wr_valid),
      .ctab_wr_code   (ctab_wr_code),
      .ctab_wr_addr   (ctab_wr_addr),
      .ctab_wr_data   (ctab_wr_data),
      .code_busy      (code_busy),
      .rg_code_loaded (rg_code_loaded)
  );

  // ---------------------------------------------------------------------------------------------
  // Configuration outputs
  // ---------------------------------------------------------------------------------------------
  assign cfg_enable           = rg_enable_q;
  assign cfg_rand_en          = rg_rand_en_q;
  assign cfg_rand_seed        = rg_rand_seed_q;
  assign cfg_cw_per_page      = rg_cw_per_page_q;
  assign cfg_pool_read_min    = rg_pool_min_q;
  assign cfg_sq_base          = rg_sq_base_q;
  assign cfg_sq_size          = rg_sq_size_q;
  assign cfg_sq_tail          = rg_sq_tail_q;
  assign cfg_sq_weight        = rg_sq_weight_q;
  assign cfg_sq_tag_resv      = rg_sq_resv_q;
  assign cfg_cq_base          = rg_cq_base_q;
  assign cfg_cq_size          = rg_cq_size_q;
  assign cfg_cq_head          = rg_cq_head_q;
  assign cfg_abort_cid        = rg_abort_cid_q;
  assign cfg_mp_en            = rg_mp_en_q;
  assign cfg_cache_en         = rg_cache_en_q;
  assign cfg_susp_en          = rg_susp_en_q;
  assign cfg_age_limit        = rg_age_limit_q;
  assign cfg_susp_reads       = rg_susp_reads_q;
  assign cfg_susp_time        = rg_susp_time_q;
  assign cfg_to_read          = rg_to_read_q;
  assign cfg_to_prog          = rg_to_prog_q;
  assign cfg_to_erase         = rg_to_erase_q;
  assign cfg_to_other         = rg_to_other_q;
  assign cfg_retry_max        = rg_retry_max_q;
  assign cfg_opc_suspend      = rg_opc_susp_q;
  assign cfg_opc_resume       = rg_opc_resume_q;
  assign cfg_feat_read_offset = rg_feat_roff_q;
  assign cfg_stat_susp_bit    = rg_stat_susp_q;

endmodule
