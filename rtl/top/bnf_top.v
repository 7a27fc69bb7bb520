// bnf_top: Basalt-NFC NAND flash back-end controller.
//
// Function: fetches commands from four submission rings in system memory over AXI4, schedules
// them on NUM_CH channels of DIES_PER_CH dies, moves page data through the codeword buffer and
// the LDPC codec, and writes completions to one completion ring. Registers behind APB4.
// Clocks: clk (core) for everything but the PHY side of each PHY adapter, which runs on
// phy_clk[c]. Resets: rst_n and phy_rst_n[c], active low, asynchronous assert, synchronized
// deassert inside. Handshakes: AXI4 and APB4 as specified; PHY interface per
// the Interfaces page. Latency and throughput: the Architecture page.
`include "bnf_assert.vh"

module bnf_top #(
    parameter integer NUM_CH = 8,  // channels
    parameter integer DIES_PER_CH = 4,  // dies (chip enables) per channel
    parameter integer NUM_PLANES = 2,  // planes per die
    parameter integer NUM_TAGS = 64,  // outstanding commands
    parameter integer PREFETCH = 8,  // descriptors prefetched per ring
    parameter integer AXI_DW = 128,  // AXI data width, buffer word width
    parameter integer AXI_IDW = 4,  // AXI ID width
    parameter integer AXI_AW = 48,  // AXI address width
    parameter integer NUM_BF = 2,  // bit-flip decoders
    parameter integer CPC = 2,  // circulants per cycle, encoder and min-sum decoder
    parameter integer BF_COL_PER_CYC = 1,  // bit-flip: 1 block column / 0 circulant per cycle
    parameter integer Z_MAX = 128,  // largest circulant size
    parameter integer BC_MAX = 144,  // largest number of block columns
    parameter integer BR_MAX = 14,  // largest number of block rows
    parameter integer NUM_CODES = 4,  // resident codes
    parameter integer BUF_SLOTS = 128,  // codeword buffer slots
    parameter integer BUF_BANKS = 4,  // codeword buffer banks
    parameter integer BCH_T_MAX = 8,  // largest outer BCH correction strength of a code
    parameter integer BCH_P = 16,  // Chien search positions per cycle of the BCH engine
    parameter integer XOR_CTX = 4,  // cross-die XOR stripe contexts
    parameter integer RB_PAR = 8  // member reads in flight of an XOR rebuild read
) (
    // Core clock, reset, scan
    input wire clk,  // core clock
    input wire rst_n,  // core reset, active low
    input wire test_mode,  // scan: clock gates on, reset sync bypassed
    // APB4 slave
    input wire [15:0] paddr,  // byte address
    input wire psel,  // select
    input wire penable,  // access phase
    input wire pwrite,  // write
    input wire [31:0] pwdata,  // write data
    input wire [3:0] pstrb,  // write strobes
    input wire [2:0] pprot,  // protection (ignored)
    output wire [31:0] prdata,  // read data
    output wire pready,  // ready
    output wire pslverr,  // error
    // AXI4 master: write address
    output wire [AXI_IDW-1:0] m_axi_awid,  // ID
    output wire [AXI_AW-1:0] m_axi_awaddr,  // address
    output wire [7:0] m_axi_awlen,  // beats - 1
    output wire [2:0] m_axi_awsize,  // bytes per beat, log2
    output wire [1:0] m_axi_awburst,  // INCR
    output wire [3:0] m_axi_awcache,  // bufferable, modifiable
    output wire [2:0] m_axi_awprot,  // protection
    output wire m_axi_awvalid,  // valid
    input wire m_axi_awready,  // ready
    // AXI4 master: write data
    output wire [AXI_DW-1:0] m_axi_wdata,  // data
    output wire [AXI_DW/8-1:0] m_axi_wstrb,  // byte strobes
    output wire m_axi_wlast,  // last beat
    output wire m_axi_wvalid,  // valid
    input wire m_axi_wready,  // ready
    // AXI4 master: write response
    input wire [AXI_IDW-1:0] m_axi_bid,  // ID
    input wire [1:0] m_axi_bresp,  // response
    input wire m_axi_bvalid,  // valid
    output wire m_axi_bready,  // ready
    // AXI4 master: read address
    output wire [AXI_IDW-1:0] m_axi_arid,  // ID
    output wire [AXI_AW-1:0] m_axi_araddr,  // address
    output wire [7:0] m_axi_arlen,  // beats - 1
    output wire [2:0] m_axi_arsize,  // bytes per beat, log2
    output wire [1:0] m_axi_arburst,  // INCR
    output wire [3:0] m_axi_arcache,  // bufferable, modifiable
    output wire [2:0] m_axi_arprot,  // protection
    output wire m_axi_arvalid,  // valid
    input wire m_axi_arready,  // ready
    // AXI4 master: read data
    input wire [AXI_IDW-1:0] m_axi_rid,  // ID
    input wire [AXI_DW-1:0] m_axi_rdata,  // data
    input wire [1:0] m_axi_rresp,  // response
    input wire m_axi_rlast,  // last beat
    input wire m_axi_rvalid,  // valid
    output wire m_axi_rready,  // ready
    // Interrupts, level, active high
    output wire irq_cmpl,  // completions (coalesced)
    output wire irq_err,  // errors (ERR_STATUS & ~ERR_MASK)
    // PHY interface, channel c in bit c (16-bit buses in [c*16 +: 16], dies in
    // [c*DIES_PER_CH +: DIES_PER_CH])
    input wire [NUM_CH-1:0] phy_clk,  // PHY clock per channel
    input wire [NUM_CH-1:0] phy_rst_n,  // PHY reset per channel, active low
    output wire [NUM_CH-1:0] phy_cle,  // command cycle, byte on dout[7:0]
    output wire [NUM_CH-1:0] phy_ale,  // address cycle, byte on dout[7:0]
    output wire [NUM_CH-1:0] phy_wen,  // data-in cycle, word on dout
    output wire [NUM_CH-1:0] phy_ren,  // data-out request
    output wire [NUM_CH*16-1:0] phy_dout,  // command, address, data to dies
    input wire [NUM_CH*16-1:0] phy_din,  // data from dies
    input wire [NUM_CH-1:0] phy_din_valid,  // phy_din carries a requested word
    output wire [NUM_CH*DIES_PER_CH-1:0] phy_ce_n,  // chip enables, active low
    input wire [NUM_CH*DIES_PER_CH-1:0] phy_rb_n  // ready/busy, low while busy
);

  // --------------------------------------------------------------------------------------------
  // Parameter checks
  // --------------------------------------------------------------------------------------------
  `BNF_ELAB_CHECK(g_chk_num_ch, NUM_CH >= 1 && NUM_CH <= 8)
  `BNF_ELAB_CHECK(g_chk_dies, DIES_PER_CH >= 1 && DIES_PER_CH <= 8)
  `BNF_ELAB_CHECK(g_chk_total_dies, NUM_CH * DIES_PER_CH <= 32)
  `BNF_ELAB_CHECK(g_chk_planes, NUM_PLANES == 1 || NUM_PLANES == 2)
  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && NUM_TAGS <= 64 && (NUM_TAGS & (NUM_TAGS - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_prefetch, PREFETCH >= 1 && PREFETCH <= 8)
  `BNF_ELAB_CHECK(g_chk_axi_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_axi_idw, AXI_IDW == 4)
  `BNF_ELAB_CHECK(g_chk_axi_aw, AXI_AW >= 32 && AXI_AW <= 64)
  `BNF_ELAB_CHECK(g_chk_num_bf, NUM_BF >= 1 && NUM_BF <= 4)
  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_z_max, Z_MAX == 32 || Z_MAX == 64 || Z_MAX == 128)
  `BNF_ELAB_CHECK(g_chk_word_z, (AXI_DW % Z_MAX == 0) || (Z_MAX % AXI_DW == 0))
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_slots,
                  BUF_SLOTS >= 8 && BUF_SLOTS <= 128 && (BUF_SLOTS & (BUF_SLOTS - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_banks, BUF_BANKS == 1 || BUF_BANKS == 2 || BUF_BANKS == 4)
  `BNF_ELAB_CHECK(g_chk_bch_t, BCH_T_MAX >= 2 && BCH_T_MAX <= 8 && 15 * BCH_T_MAX <= AXI_DW)
  `BNF_ELAB_CHECK(g_chk_bch_p, BCH_P >= 1 && AXI_DW % BCH_P == 0)

  // --------------------------------------------------------------------------------------------
  // Derived widths
  // --------------------------------------------------------------------------------------------
  localparam integer NDIE = NUM_CH * DIES_PER_CH;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer CTX_W = SLOT_W;
  localparam integer DIE_W = (NDIE > 1) ? $clog2(NDIE) : 1;
  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam integer CTAB_AW = 13;  // code-table image word address (the LDPC codec page)
  localparam integer CNT_W = $clog2(BC_MAX * Z_MAX + 1);  // ones count of a codeword
  localparam integer STRB_W = AXI_DW / 8;

  // --------------------------------------------------------------------------------------------
  // Reset synchronizer of the core domain (the PHY domains' are inside the PHY adapters)
  // --------------------------------------------------------------------------------------------
  wire rst_n_sync;

  bnf_rst_sync #(
      .STAGES(2)
  ) u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .test_mode(test_mode),
      .rst_n_out(rst_n_sync)
  );

  // --------------------------------------------------------------------------------------------
  // Register file outputs (configuration levels, doorbells, code-table broadcast)
  // --------------------------------------------------------------------------------------------
  wire                           cfg_enable;
  wire                           cfg_rand_en;
  wire    [                22:0] cfg_rand_seed;
  wire    [                 3:0] cfg_cw_per_page;
  wire    [                 7:0] cfg_pool_read_min;
  wire    [            4*64-1:0] cfg_sq_base;
  wire    [            4*16-1:0] cfg_sq_size;
  wire    [            4*16-1:0] cfg_sq_tail;
  wire    [                 3:0] rg_sq_db;
  wire    [             4*8-1:0] cfg_sq_weight;
  wire    [             4*8-1:0] cfg_sq_tag_resv;
  wire    [                63:0] cfg_cq_base;
  wire    [                15:0] cfg_cq_size;
  wire    [                15:0] cfg_cq_head;
  wire                           rg_cq_db;
  wire    [                15:0] cfg_abort_cid;
  wire                           rg_abort_valid;
  wire                           cfg_mp_en;
  wire                           cfg_cache_en;
  wire                           cfg_susp_en;
  wire    [                15:0] cfg_pair_hold;
  wire    [                15:0] cfg_age_limit;
  wire    [                 7:0] cfg_susp_reads;
  wire    [                15:0] cfg_susp_time;
  wire    [                15:0] cfg_to_read;
  wire    [                15:0] cfg_to_prog;
  wire    [                15:0] cfg_to_erase;
  wire    [                15:0] cfg_to_other;
  wire    [                 3:0] cfg_retry_max;
  wire    [                 7:0] cfg_opc_suspend;
  wire    [                 7:0] cfg_opc_resume;
  wire    [                 7:0] cfg_feat_read_offset;
  wire    [                 2:0] cfg_stat_susp_bit;
  wire    [        NUM_CH*8-1:0] cfg_t_wb;
  wire    [        NUM_CH*8-1:0] cfg_t_whr;
  wire    [        NUM_CH*8-1:0] cfg_t_adl;
  wire    [        NUM_CH*8-1:0] cfg_t_ccs;
  wire    [        NUM_CH*8-1:0] cfg_t_rhw;
  wire    [        NUM_CH*8-1:0] cfg_t_rr;
  wire    [       NUM_CH*16-1:0] cfg_t_feat;
  wire    [       NUM_CH*16-1:0] cfg_t_rst;
  wire    [       NUM_CH*16-1:0] cfg_t_susp;
  wire    [          NUM_CH-1:0] cfg_poll_mode;
  wire    [       NUM_CH*16-1:0] cfg_poll_interval;
  wire    [                 5:0] cfg_bf_max_iter;
  wire    [                47:0] cfg_bf_thr_w;
  wire    [                11:0] cfg_bf_thr_t;
  wire    [                 5:0] cfg_ms_max_iter;
  wire    [                 2:0] cfg_ms_offset;
  wire    [                 6:0] cfg_ms_hard_mag;
  wire    [                27:0] cfg_ms_soft_mag;
  wire    [                23:0] cfg_soft_llr;
  wire    [                 3:0] cfg_retry_steps;
  wire    [                11:0] cfg_soft_set;
  wire    [            8*32-1:0] cfg_retry_set;
  // Read-level tracking: fields, table access, the entry RLT_TRK_SEL selects
  wire    [                 3:0] cfg_rlt_num;
  wire                           cfg_rlt_tie_hi;
  wire                           cfg_rlt_trk_en;
  wire                           cfg_rlt_retry_upd;
  wire    [            8*32-1:0] cfg_rlt_set;
  wire    [                 7:0] cfg_rlt_sel_die;
  wire    [                 3:0] cfg_rlt_sel_grp;
  wire                           rg_rlt_clr;
  wire                           rg_rlt_trk_wr;
  wire    [                 3:0] rg_rlt_trk_wdata;
  wire    [                 3:0] sts_rlt_trk;
  wire                           ctab_wr_valid;
  wire    [                 1:0] ctab_wr_code;
  wire    [         CTAB_AW-1:0] ctab_wr_addr;
  wire    [                31:0] ctab_wr_data;
  // Codes with a CTAB_DATA write in flight: no unit accepts a job of them
  wire    [       NUM_CODES-1:0] ctab_hold;
  wire    [       NUM_CODES-1:0] rg_code_loaded;
  // outer BCH strength per code (the Outer BCH code page, "Code-table field")
  wire    [     4*NUM_CODES-1:0] cfg_bch_t;
  wire                           rg_perf_clear;

  // Code-busy flags of every code-table consumer, ORed for the register file's write refusal
  wire    [       NUM_CODES-1:0] enc_code_busy;
  // codes of the DMA's staging jobs (their outer BCH strength is taken at the job's start)
  wire    [       NUM_CODES-1:0] dh_code_busy;
  wire    [NUM_BF*NUM_CODES-1:0] bf_code_busy;
  wire    [       NUM_CODES-1:0] ms_code_busy;
  wire    [       NUM_CODES-1:0] sc_code_busy;
  // Codes the min-sum decoder's code-table copy rejected, for CTAB_STATUS[15:12]
  // (sts_code_reject).
  wire    [       NUM_CODES-1:0] ms_code_reject;
  wire    [NUM_CH*NUM_CODES-1:0] cs_code_busy;
  reg     [       NUM_CODES-1:0] code_busy_any;

  integer                        i_busy;
  always @(*) begin
    code_busy_any = enc_code_busy | ms_code_busy | sc_code_busy | dh_code_busy;
    for (i_busy = 0; i_busy < NUM_BF; i_busy = i_busy + 1) begin
      code_busy_any = code_busy_any | bf_code_busy[i_busy*NUM_CODES+:NUM_CODES];
    end
    for (i_busy = 0; i_busy < NUM_CH; i_busy = i_busy + 1) begin
      code_busy_any = code_busy_any | cs_code_busy[i_busy*NUM_CODES+:NUM_CODES];
    end
  end

  // --------------------------------------------------------------------------------------------
  // Status and events into the register file
  // --------------------------------------------------------------------------------------------
  wire [SLOT_W:0] sts_pool_free;
  // the register field is 8 bits wide (at most 128 slots, checked above)
  wire [     7:0] sts_pool_free_w8;
  generate
    if (SLOT_W < 7) begin : g_pool_pad
      assign sts_pool_free_w8 = {{(7 - SLOT_W) {1'b0}}, sts_pool_free};
    end else begin : g_pool_full
      assign sts_pool_free_w8 = sts_pool_free;
    end
  endgenerate
  wire [              4*16-1:0] sts_sq_head;
  wire [                  15:0] sts_cq_tail;
  wire                          sts_cq_phase;
  wire [                  14:0] sts_cq_lost;
  wire                          sts_abort_busy;
  wire                          sts_abort_found;
  wire                          ev_cmpl;
  wire                          ev_fetch_err;
  wire                          ev_host_rd_err;
  wire                          ev_host_wr_err;
  wire                          ev_cpl_wr_err;
  wire                          ev_uncorr;
  wire                          ev_pe_fail;
  wire                          ev_timeout;
  wire                          ev_die_offline;
  wire                          ev_wcrc_err;
  wire                          ev_invalid;
  wire                          qm_log_valid;
  wire                          qm_log_ready;
  wire [                 127:0] qm_log_data;
  wire                          qm_cnt_valid;
  wire [             DIE_W-1:0] qm_cnt_die;
  wire [                   1:0] qm_cnt_kind;
  wire [            NUM_CH-1:0] ph_perf_word;
  wire [            NUM_CH-1:0] ph_pause;
  wire [                  31:0] ms_edges_used;
  wire [                  31:0] ms_edges_offered;
  wire [                   3:0] rc_ev_tier;
  wire                          rc_ev_uncorr;

  // --------------------------------------------------------------------------------------------
  // AXI requesters
  // --------------------------------------------------------------------------------------------
  wire                          qf_ar_valid;
  wire                          qf_ar_ready;
  wire [           AXI_IDW-1:0] qf_ar_id;
  wire [            AXI_AW-1:0] qf_ar_addr;
  wire [                   7:0] qf_ar_len;
  wire                          qf_r_valid;
  wire                          qf_r_ready;
  wire [           AXI_IDW-1:0] qf_r_id;
  wire [            AXI_DW-1:0] qf_r_data;
  wire [                   1:0] qf_r_resp;
  wire                          qf_r_last;
  wire                          dh_ar_valid;
  wire                          dh_ar_ready;
  wire [           AXI_IDW-1:0] dh_ar_id;
  wire [            AXI_AW-1:0] dh_ar_addr;
  wire [                   7:0] dh_ar_len;
  wire                          dh_r_valid;
  wire                          dh_r_ready;
  wire [           AXI_IDW-1:0] dh_r_id;
  wire [            AXI_DW-1:0] dh_r_data;
  wire [                   1:0] dh_r_resp;
  wire                          dh_r_last;
  wire                          qc_aw_valid;
  wire                          qc_aw_ready;
  wire [           AXI_IDW-1:0] qc_aw_id;
  wire [            AXI_AW-1:0] qc_aw_addr;
  wire [                   7:0] qc_aw_len;
  wire                          qc_w_valid;
  wire                          qc_w_ready;
  wire [            AXI_DW-1:0] qc_w_data;
  wire [            STRB_W-1:0] qc_w_strb;
  wire                          qc_w_last;
  wire                          qc_b_valid;
  wire                          qc_b_ready;
  wire [           AXI_IDW-1:0] qc_b_id;
  wire [                   1:0] qc_b_resp;
  wire                          ds_aw_valid;
  wire                          ds_aw_ready;
  wire [           AXI_IDW-1:0] ds_aw_id;
  wire [            AXI_AW-1:0] ds_aw_addr;
  wire [                   7:0] ds_aw_len;
  wire                          ds_w_valid;
  wire                          ds_w_ready;
  wire [            AXI_DW-1:0] ds_w_data;
  wire [            STRB_W-1:0] ds_w_strb;
  wire                          ds_w_last;
  wire                          ds_b_valid;
  wire                          ds_b_ready;
  wire [           AXI_IDW-1:0] ds_b_id;
  wire [                   1:0] ds_b_resp;

  // --------------------------------------------------------------------------------------------
  // Queue manager, scheduler, DMA, recovery controller
  // --------------------------------------------------------------------------------------------
  wire                          qm_cmd_valid;
  wire                          qm_cmd_ready;
  wire [             TAG_W-1:0] qm_cmd_tag;
  wire [                   1:0] qm_cmd_ring;
  wire [                   3:0] qm_cmd_kind;
  wire [             DIE_W-1:0] qm_cmd_die;
  wire [                  19:0] qm_cmd_row;
  wire [                   2:0] qm_cmd_cw_start;
  wire [                   3:0] qm_cmd_cw_cnt;
  wire [                   1:0] qm_cmd_code;
  wire [                   7:0] qm_cmd_faddr;
  wire [                  31:0] qm_cmd_fdata;
  wire                          qm_cmd_nopair;
  wire                          qm_cmd_nocache;
  wire                          sd_done_valid;
  wire                          sd_done_ready;
  wire [             TAG_W-1:0] sd_done_tag;
  wire [                   7:0] sd_done_status;
  wire [                  31:0] sd_done_data;
  wire                          qm_h2s_valid;
  wire                          qm_h2s_ready;
  wire [             TAG_W-1:0] qm_h2s_tag;
  wire [            AXI_AW-1:0] qm_h2s_daddr;
  wire [            AXI_AW-1:0] qm_h2s_maddr;
  wire [                   3:0] qm_h2s_cw_cnt;
  wire [                   1:0] qm_h2s_code;
  wire [                   1:0] qm_h2s_xmode;
  wire [                   3:0] qm_h2s_xctx;
  wire [                   4:0] qm_h2s_xcnt;
  wire [             TAG_W-1:0] ds_tt_tag;
  wire [            AXI_AW-1:0] qm_tt_daddr;
  wire [            AXI_AW-1:0] qm_tt_maddr;
  wire [                   2:0] qm_tt_cw_start;
  wire                          qm_tt_aborted;
  wire                          rc_cw_valid;
  wire                          rc_cw_ready;
  wire [             TAG_W-1:0] rc_cw_tag;
  wire [                   2:0] rc_cw_cw;
  wire [                   7:0] rc_cw_status;
  wire [                   2:0] rc_cw_tier;
  wire [                   5:0] rc_cw_iter;
  wire [                  15:0] rc_cw_flips;
  wire [                   3:0] rc_cw_retry;
  wire                          rc_cw_crc_err;
  wire                          rc_cw_bch;
  wire                          qm_abort_valid;
  wire [             TAG_W-1:0] qm_abort_tag;
  wire                          dh_stg_valid;
  wire                          dh_stg_ready;
  wire [             TAG_W-1:0] dh_stg_tag;
  wire [                   2:0] dh_stg_cw;
  wire [            SLOT_W-1:0] dh_stg_slot;
  wire                          dh_stg_err;
  wire                          dh_stg_sinc;
  // Cross-die XOR parity: the DMA's hooks into the context store and state
  wire                          dh_xa_valid;
  wire [                   3:0] dh_xa_ctx;
  wire [                   2:0] dh_xa_sec;
  wire [            WORD_W-1:0] dh_xa_word;
  wire [            AXI_DW-1:0] dh_xa_data;
  wire                          dh_xr_req_valid;
  wire                          dh_xr_req_ready;
  wire [                   3:0] dh_xr_req_ctx;
  wire [                   2:0] dh_xr_req_sec;
  wire                          xs_xr_valid;
  wire                          xs_xr_ready;
  wire [            AXI_DW-1:0] xs_xr_data;
  wire                          xs_xr_last;
  wire                          dh_xe_staged;
  wire [                   3:0] dh_xe_staged_ctx;
  wire                          dh_xe_mfail;
  wire [                   3:0] dh_xe_mfail_ctx;
  wire [                   1:0] dh_xe_clear;
  wire [                   7:0] dh_xe_clear_ctx;
  wire                          dh_xe_sinc;
  wire [                   1:0] dh_xrec_live;
  wire [                   3:0] dh_xrec_mode;
  wire [                   7:0] dh_xrec_ctx;
  wire [         XOR_CTX*5-1:0] xs_count;
  wire [           XOR_CTX-1:0] xs_broken;
  wire [        XOR_CTX*32-1:0] sts_xor_ctx_state;
  wire [                  31:0] sts_xor_err_cnt;
  wire                          cfg_xor_en;
  // XOR rebuild engine
  wire                          xm_ar_valid;
  wire                          xm_ar_ready;
  wire [           AXI_IDW-1:0] xm_ar_id;
  wire [            AXI_AW-1:0] xm_ar_addr;
  wire [                   7:0] xm_ar_len;
  wire                          xm_r_valid;
  wire                          xm_r_ready;
  wire [           AXI_IDW-1:0] xm_r_id;
  wire [            AXI_DW-1:0] xm_r_data;
  wire [                   1:0] xm_r_resp;
  wire                          xm_r_last;
  wire                          rj_valid;
  wire                          rj_full;
  wire [             TAG_W-1:0] rj_tag;
  wire [                   1:0] rj_ring;
  wire [                   2:0] rj_cws;
  wire [                   3:0] rj_cwc;
  wire [                   4:0] rj_len;
  wire [            AXI_AW-9:0] rj_list;
  wire                          rj_nopair;
  wire                          rj_nocache;
  wire                          mr_valid;
  wire                          mr_take;
  wire [             TAG_W-1:0] mr_tag;
  wire [                   1:0] mr_ring;
  wire [                   7:0] mr_die;
  wire [                  19:0] mr_row;
  wire [                   2:0] mr_cws;
  wire [                   3:0] mr_cwc;
  wire [                   1:0] mr_code;
  wire                          mr_nopair;
  wire                          mr_nocache;
  wire [          NUM_TAGS-1:0] xr_member_vec;
  wire [          NUM_TAGS-1:0] xr_rb_vec;
  wire [                   7:0] xr_midx;
  wire [          NUM_TAGS-1:0] qm_ab_aborted;
  wire [          NUM_TAGS-1:0] qm_pc_open;
  wire                          xa_valid;
  wire                          xa_ready;
  wire [             TAG_W-1:0] xa_tag;
  wire                          mc_valid;
  wire [             TAG_W-1:0] mc_tag;
  wire [                   7:0] mc_status;
  wire [                  31:0] mc_word1;
  wire                          rc_taken;
  wire [                   7:0] rc_status;
  wire                          xd_valid;
  wire                          xd_ready;
  wire [             TAG_W-1:0] xd_tag;
  wire [                   7:0] xd_status;
  wire                          xc_valid;
  wire                          xc_ready;
  wire [             TAG_W-1:0] xc_tag;
  wire [                   2:0] xc_cw;
  wire [                   7:0] xc_status;
  wire [                   2:0] xc_tier;
  wire [                   5:0] xc_iter;
  wire [                  15:0] xc_flips;
  wire [                   3:0] xc_retry;
  wire                          xc_crc;
  wire                          da_valid;
  wire [                   2:0] da_sec;
  wire [            WORD_W-1:0] da_word;
  wire [            AXI_DW-1:0] da_data;
  wire                          xo_valid;
  wire                          xo_ready;
  wire [             TAG_W-1:0] xo_tag;
  wire [                   2:0] xo_cw;
  wire [            SLOT_W-1:0] xo_ctx;
  wire                          xo_rreq_valid;
  wire                          xo_rreq_ready;
  wire [            SLOT_W-1:0] xo_rreq_ctx;
  wire [            WORD_W-1:0] xo_rreq_word;
  wire [            WORD_W-1:0] xo_rreq_len;
  wire                          xo_rdat_valid;
  wire                          xo_rdat_ready;
  wire [            AXI_DW-1:0] xo_rdat_data;
  wire                          xo_rdat_last;
  wire                          xo_done_valid;
  wire                          xo_done_ready;
  wire [            SLOT_W-1:0] xo_done_ctx;
  wire [                   7:0] xo_done_status;
  wire                          sts_xor_rb_busy;
  wire [                  31:0] sts_xor_reb_cnt;
  wire                          rc_rd_valid;
  wire                          rc_rd_ready;
  wire [             TAG_W-1:0] rc_rd_tag;
  wire [             CTX_W-1:0] rc_rd_ctx;
  wire [             DIE_W-1:0] rc_rd_die;
  wire [                  19:0] rc_rd_row;
  wire [                   2:0] rc_rd_cw;
  wire [                   1:0] rc_rd_code;
  wire [                   3:0] rc_rd_oset;
  wire                          rc_rd_soft;
  wire                          sd_rd_drop_valid;
  wire                          sd_rd_drop_ready;
  wire [             CTX_W-1:0] sd_rd_drop_ctx;
  // Reason of a dropped re-read (TIMEOUT, DIE_OFFLINE, ABORTED), from the die scheduler.
  wire [                   7:0] sd_rd_drop_status;
  // Suspend events of the die scheduler, counted by the register file (DIE_SUSP).
  wire                          sd_perf_susp_valid;
  wire [             DIE_W-1:0] sd_perf_susp_die;
  wire                          sd_perf_susp_cross;
  wire                          rc_s2h_valid;
  wire                          rc_s2h_ready;
  wire [             TAG_W-1:0] rc_s2h_tag;
  wire [             CTX_W-1:0] rc_s2h_ctx;
  wire [            SLOT_W-1:0] rc_s2h_slot;
  wire [                   2:0] rc_s2h_cw;
  wire                          ds_done_valid;
  wire                          ds_done_ready;
  wire [             CTX_W-1:0] ds_done_ctx;
  wire [                   7:0] ds_done_status;

  // Die operations and dones, channel c in [c*W +: W]
  wire [            NUM_CH-1:0] sd_op_valid;
  wire [            NUM_CH-1:0] sd_op_ready;
  wire [          NUM_CH*4-1:0] sd_op_kind;
  wire [       NUM_CH*CE_W-1:0] sd_op_ce;
  wire [      NUM_CH*TAG_W-1:0] sd_op_tag;
  wire [         NUM_CH*20-1:0] sd_op_row;
  wire [          NUM_CH*3-1:0] sd_op_cw_start;
  wire [          NUM_CH*4-1:0] sd_op_cw_cnt;
  wire [          NUM_CH*2-1:0] sd_op_code;
  wire [          NUM_CH*4-1:0] sd_op_oset;
  wire [          NUM_CH*2-1:0] sd_op_nreads;
  wire [      NUM_CH*CTX_W-1:0] sd_op_rctx;
  wire [            NUM_CH-1:0] sd_op_rctx_vld;
  wire [          NUM_CH*8-1:0] sd_op_faddr;
  wire [         NUM_CH*32-1:0] sd_op_fdata;
  wire [   NUM_CH*8*SLOT_W-1:0] sd_op_slots;
  wire [          NUM_CH*2-1:0] sd_op_cache;
  wire [         NUM_CH*20-1:0] sd_op_nrow;
  wire [            NUM_CH-1:0] sd_op_nrow_vld;
  wire [            NUM_CH-1:0] sd_op_mp;
  wire [      NUM_CH*TAG_W-1:0] sd_op_tag2;
  wire [         NUM_CH*20-1:0] sd_op_row2;
  wire [          NUM_CH*3-1:0] sd_op_cw_start2;
  wire [          NUM_CH*4-1:0] sd_op_cw_cnt2;
  wire [   NUM_CH*8*SLOT_W-1:0] sd_op_slots2;
  wire [NUM_CH*DIES_PER_CH-1:0] cs_ctx_busy;
  wire [NUM_CH*DIES_PER_CH-1:0] sd_rr_wait;
  wire [NUM_CH*DIES_PER_CH-1:0] sd_rd_wait;
  wire [            NUM_CH-1:0] cs_done_valid;
  wire [            NUM_CH-1:0] cs_done_ready;
  wire [       NUM_CH*CE_W-1:0] cs_done_ce;
  wire [          NUM_CH*4-1:0] cs_done_kind;
  wire [      NUM_CH*TAG_W-1:0] cs_done_tag;
  wire [      NUM_CH*TAG_W-1:0] cs_done_tag2;
  wire [            NUM_CH-1:0] cs_done_mp;
  wire [          NUM_CH*8-1:0] cs_done_status;
  wire [         NUM_CH*32-1:0] cs_done_data;
  wire [            NUM_CH-1:0] cs_done_offline;
  wire [            NUM_CH-1:0] cs_done_susp_done;

  // Die state of every channel's sequencer: channel c die ce in [(c*DIES_PER_CH+ce)*16 +: 16].
  wire [           NDIE*16-1:0] cs_die_state;

  // Per-channel buffer ports of the PHY adapters and the sequencers' slot reservations
  wire [            NUM_CH-1:0] ph_rreq_valid;
  wire [            NUM_CH-1:0] ph_rreq_ready;
  wire [     NUM_CH*SLOT_W-1:0] ph_rreq_slot;
  wire [     NUM_CH*WORD_W-1:0] ph_rreq_word;
  wire [     NUM_CH*WORD_W-1:0] ph_rreq_len;
  wire [            NUM_CH-1:0] ph_rdat_valid;
  wire [            NUM_CH-1:0] ph_rdat_ready;
  wire [     NUM_CH*AXI_DW-1:0] ph_rdat_data;
  wire [            NUM_CH-1:0] ph_rdat_last;
  wire [            NUM_CH-1:0] ph_wr_valid;
  wire [            NUM_CH-1:0] ph_wr_ready;
  wire [     NUM_CH*SLOT_W-1:0] ph_wr_slot;
  wire [     NUM_CH*WORD_W-1:0] ph_wr_word;
  wire [     NUM_CH*AXI_DW-1:0] ph_wr_data;
  wire [            NUM_CH-1:0] ph_free_valid;
  wire [            NUM_CH-1:0] ph_free_ready;
  wire [     NUM_CH*SLOT_W-1:0] ph_free_slot;
  wire [            NUM_CH-1:0] cs_alloc_valid;
  wire [            NUM_CH-1:0] cs_alloc_ready;
  wire [            NUM_CH-1:0] cs_alloc_pool;
  wire [          NUM_CH*4-1:0] cs_alloc_n;
  wire [            NUM_CH-1:0] cs_agnt_valid;
  wire [            NUM_CH-1:0] cs_rc_alloc_valid;
  wire [            NUM_CH-1:0] cs_rc_alloc_ready;
  wire [          NUM_CH*4-1:0] cs_rc_alloc_n;
  wire [            NUM_CH-1:0] cs_rc_agnt_valid;
  wire [     NUM_CH*SLOT_W-1:0] cs_agnt_slot;

  // Codewords arriving from the PHY adapters
  wire [            NUM_CH-1:0] ph_cw_valid;
  wire [            NUM_CH-1:0] ph_cw_ready;
  wire [      NUM_CH*TAG_W-1:0] ph_cw_tag;
  wire [     NUM_CH*SLOT_W-1:0] ph_cw_slot;
  wire [          NUM_CH*3-1:0] ph_cw_cw;
  wire [          NUM_CH*2-1:0] ph_cw_code;
  wire [      NUM_CH*CTX_W-1:0] ph_cw_rctx;
  wire [            NUM_CH-1:0] ph_cw_rctx_vld;
  wire [         NUM_CH*20-1:0] ph_cw_row;
  wire [       NUM_CH*CE_W-1:0] ph_cw_ce;
  wire [      NUM_CH*CNT_W-1:0] ph_cw_ones;
  wire [            NUM_CH-1:0] ph_cw_sweep;  // a sweep read's codeword: to the sweep controller
  wire [            NUM_CH-1:0] rc_ph_cw_ready;  // the recovery controller takes a report
  // Read-level sweep: channel sequencers to and from the sweep controller
  wire [            NUM_CH-1:0] cs_sw_start;
  wire [            NUM_CH-1:0] cs_sw_go;
  wire [       NUM_CH*CE_W-1:0] cs_sw_ce;
  wire [          NUM_CH*4-1:0] cs_sw_grp;
  wire [          NUM_CH*4-1:0] cs_sw_n;
  wire [            NUM_CH-1:0] cs_sw_apply;
  wire [      NUM_CH*TAG_W-1:0] cs_sw_tag;
  wire [            NUM_CH-1:0] sw_res_valid;
  wire [                   7:0] sw_res_status;
  wire [                  31:0] sw_res_w1;
  wire [            NUM_CH-1:0] sw_wr_valid;
  wire [              CE_W-1:0] sw_wr_ce;
  wire [                   3:0] sw_wr_grp;
  wire [                   2:0] sw_wr_idx;
  wire                          rs_valid;
  wire                          rs_ready;
  wire [             TAG_W-1:0] rs_tag;
  wire [                 255:0] rs_data;
  wire                          rs_done_valid;
  wire [                   7:0] rs_done_status;

  // Codec buffer ports and jobs
  wire                          enc_rreq_valid;
  wire                          enc_rreq_ready;
  wire [            SLOT_W-1:0] enc_rreq_slot;
  wire [            WORD_W-1:0] enc_rreq_word;
  wire [            WORD_W-1:0] enc_rreq_len;
  wire                          enc_rdat_valid;
  wire                          enc_rdat_ready;
  wire [            AXI_DW-1:0] enc_rdat_data;
  wire                          enc_rdat_last;
  wire                          enc_wr_valid;
  wire                          enc_wr_ready;
  wire [            SLOT_W-1:0] enc_wr_slot;
  wire [            WORD_W-1:0] enc_wr_word;
  wire [            AXI_DW-1:0] enc_wr_data;
  wire                          enc_job_valid;
  wire                          enc_job_ready;
  wire [            SLOT_W-1:0] enc_job_slot;
  wire [                   1:0] enc_job_code;
  wire [             TAG_W-1:0] enc_job_tag;
  wire                          enc_done_valid;
  wire                          enc_done_ready;
  wire [            SLOT_W-1:0] enc_done_slot;
  wire [             TAG_W-1:0] enc_done_tag;
  wire [            NUM_BF-1:0] bf_rreq_valid;
  wire [            NUM_BF-1:0] bf_rreq_ready;
  wire [     NUM_BF*SLOT_W-1:0] bf_rreq_slot;
  wire [     NUM_BF*WORD_W-1:0] bf_rreq_word;
  wire [     NUM_BF*WORD_W-1:0] bf_rreq_len;
  wire [            NUM_BF-1:0] bf_rdat_valid;
  wire [            NUM_BF-1:0] bf_rdat_ready;
  wire [     NUM_BF*AXI_DW-1:0] bf_rdat_data;
  wire [            NUM_BF-1:0] bf_rdat_last;
  wire [            NUM_BF-1:0] bf_wr_valid;
  wire [            NUM_BF-1:0] bf_wr_ready;
  wire [     NUM_BF*SLOT_W-1:0] bf_wr_slot;
  wire [     NUM_BF*WORD_W-1:0] bf_wr_word;
  wire [     NUM_BF*AXI_DW-1:0] bf_wr_data;
  wire [            NUM_BF-1:0] bf_job_valid;
  wire [            NUM_BF-1:0] bf_job_ready;
  wire [     NUM_BF*SLOT_W-1:0] bf_job_slot;
  wire [          NUM_BF*2-1:0] bf_job_code;
  wire [      NUM_BF*CTX_W-1:0] bf_job_ctx;
  wire [            NUM_BF-1:0] bf_res_valid;
  wire [            NUM_BF-1:0] bf_res_ready;
  wire [      NUM_BF*CTX_W-1:0] bf_res_ctx;
  wire [            NUM_BF-1:0] bf_res_ok;
  wire [            NUM_BF-1:0] bf_res_abort;
  wire [         BUF_SLOTS-1:0] rc_cx_aborted;
  wire [          NUM_BF*6-1:0] bf_res_iter;
  wire [         NUM_BF*16-1:0] bf_res_flips;
  // bf_res_* go from the BCH result stages to the recovery controller; bfd_res_* are the
  // decoders' own results
  wire [            NUM_BF-1:0] bf_res_bch;
  wire [            NUM_BF-1:0] bfd_res_valid;
  wire [            NUM_BF-1:0] bfd_res_ready;
  wire [      NUM_BF*CTX_W-1:0] bfd_res_ctx;
  wire [            NUM_BF-1:0] bfd_res_ok;
  wire [            NUM_BF-1:0] bfd_res_abort;
  wire [          NUM_BF*6-1:0] bfd_res_iter;
  wire [         NUM_BF*16-1:0] bfd_res_flips;
  wire                          sc0_rreq_valid;
  wire                          sc0_rreq_ready;
  wire [            SLOT_W-1:0] sc0_rreq_slot;
  wire [            WORD_W-1:0] sc0_rreq_word;
  wire [            WORD_W-1:0] sc0_rreq_len;
  wire                          sc0_rdat_valid;
  wire                          sc0_rdat_ready;
  wire [            AXI_DW-1:0] sc0_rdat_data;
  wire                          sc0_rdat_last;
  wire                          sc1_rreq_valid;
  wire                          sc1_rreq_ready;
  wire [            SLOT_W-1:0] sc1_rreq_slot;
  wire [            WORD_W-1:0] sc1_rreq_word;
  wire [            WORD_W-1:0] sc1_rreq_len;
  wire                          sc1_rdat_valid;
  wire                          sc1_rdat_ready;
  wire [            AXI_DW-1:0] sc1_rdat_data;
  wire                          sc1_rdat_last;
  wire                          sc2_rreq_valid;
  wire                          sc2_rreq_ready;
  wire [            SLOT_W-1:0] sc2_rreq_slot;
  wire [            WORD_W-1:0] sc2_rreq_word;
  wire [            WORD_W-1:0] sc2_rreq_len;
  wire                          sc2_rdat_valid;
  wire                          sc2_rdat_ready;
  wire [            AXI_DW-1:0] sc2_rdat_data;
  wire                          sc2_rdat_last;
  wire                          sc_job_valid;
  wire                          sc_job_ready;
  wire                          sc_job_soft;
  wire [            SLOT_W-1:0] sc_job_slot0;
  wire [            SLOT_W-1:0] sc_job_slot1;
  wire [            SLOT_W-1:0] sc_job_slot2;
  wire [                   1:0] sc_job_code;
  wire                          sc_llr_valid;
  wire                          sc_llr_ready;
  wire [           Z_MAX*3-1:0] sc_llr_data;
  wire                          sc_llr_last;
  // the combiner's record of a min-sum pair, held until the decoder takes the pair's job
  wire                          sc_pair_valid;
  wire [                   9:0] sc_pair_n_b;
  wire                          ms_pair_take;
  wire                          ms_job_valid;
  wire                          ms_job_ready;
  wire                          ms_job_soft;
  wire [            SLOT_W-1:0] ms_job_wb_slot;
  wire [                   1:0] ms_job_code;
  wire [             CTX_W-1:0] ms_job_ctx;
  wire                          ms_res_valid;
  wire                          ms_res_ready;
  wire [             CTX_W-1:0] ms_res_ctx;
  wire                          ms_res_ok;
  wire                          ms_res_abort;
  wire [                   5:0] ms_res_iter;
  wire                          ms_res_bch;
  wire                          msd_res_valid;
  wire                          msd_res_ready;
  wire [             CTX_W-1:0] msd_res_ctx;
  wire                          msd_res_ok;
  wire                          msd_res_abort;
  wire                          msd_res_lim;
  wire [                   5:0] msd_res_iter;
  // outer BCH correction engine: buffer agent port bc, result, counters and status
  wire                          bc_rreq_valid;
  wire                          bc_rreq_ready;
  wire [            SLOT_W-1:0] bc_rreq_slot;
  wire [            WORD_W-1:0] bc_rreq_word;
  wire [            WORD_W-1:0] bc_rreq_len;
  wire                          bc_rdat_valid;
  wire                          bc_rdat_ready;
  wire [            AXI_DW-1:0] bc_rdat_data;
  wire                          bc_rdat_last;
  wire                          bc_wr_valid;
  wire                          bc_wr_ready;
  wire [            SLOT_W-1:0] bc_wr_slot;
  wire [            WORD_W-1:0] bc_wr_word;
  wire [            AXI_DW-1:0] bc_wr_data;
  wire                          bc_res_valid;
  wire                          bc_res_ready;
  wire [             CTX_W-1:0] bc_res_ctx;
  wire                          bc_res_ok;
  wire                          bc_res_ms;
  wire                          cfg_bch_en;
  wire                          ev_bch_nz;
  wire                          ev_bch_corr;
  wire                          ev_bch_fail;
  wire [                   3:0] ev_bch_nerr;
  wire [                   2:0] sts_bch_queue;
  wire                          ms_wr_valid;
  wire                          ms_wr_ready;
  wire [            SLOT_W-1:0] ms_wr_slot;
  wire [            WORD_W-1:0] ms_wr_word;
  wire [            AXI_DW-1:0] ms_wr_data;
  wire                          dh_wr_valid;
  wire                          dh_wr_ready;
  wire [            SLOT_W-1:0] dh_wr_slot;
  wire [            WORD_W-1:0] dh_wr_word;
  wire [            AXI_DW-1:0] dh_wr_data;
  wire                          dh_alloc_valid;
  wire                          dh_alloc_ready;
  wire                          dh_alloc_pool;
  wire [                   3:0] dh_alloc_n;
  wire                          dh_agnt_valid;
  wire [            SLOT_W-1:0] dh_agnt_slot;
  wire                          dh_free_valid;
  wire                          dh_free_ready;
  wire [            SLOT_W-1:0] dh_free_slot;
  wire                          ds_rreq_valid;
  wire                          ds_rreq_ready;
  wire [            SLOT_W-1:0] ds_rreq_slot;
  wire [            WORD_W-1:0] ds_rreq_word;
  wire [            WORD_W-1:0] ds_rreq_len;
  wire                          ds_rdat_valid;
  wire                          ds_rdat_ready;
  wire [            AXI_DW-1:0] ds_rdat_data;
  wire                          ds_rdat_last;
  wire                          ds_free_valid;
  wire                          ds_free_ready;
  wire [            SLOT_W-1:0] ds_free_slot;
  wire                          rc_free_valid;
  wire                          rc_free_ready;
  wire [            SLOT_W-1:0] rc_free_slot;
  wire                          sd_free_valid;
  wire                          sd_free_ready;
  wire [            SLOT_W-1:0] sd_free_slot;

  // ============================================================================================
  // Register file
  // ============================================================================================
  bnf_regs #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .AXI_DW     (AXI_DW),
      .NUM_BF     (NUM_BF),
      .CPC        (CPC),
      .Z_MAX      (Z_MAX),
      .BC_MAX     (BC_MAX),
      .BR_MAX     (BR_MAX),
      .NUM_CODES  (NUM_CODES),
      .BUF_SLOTS  (BUF_SLOTS),
      .BCH_T_MAX  (BCH_T_MAX),
      .XOR_CTX    (XOR_CTX)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq_cmpl            (irq_cmpl),
      .irq_err             (irq_err),
      .cfg_enable          (cfg_enable),
      .cfg_rand_en         (cfg_rand_en),
      .cfg_rand_seed       (cfg_rand_seed),
      .cfg_cw_per_page     (cfg_cw_per_page),
      .cfg_pool_read_min   (cfg_pool_read_min),
      .sts_pool_free       (sts_pool_free_w8),
      .cfg_sq_base         (cfg_sq_base),
      .cfg_sq_size         (cfg_sq_size),
      .cfg_sq_tail         (cfg_sq_tail),
      .rg_sq_db            (rg_sq_db),
      .cfg_sq_weight       (cfg_sq_weight),
      .cfg_sq_tag_resv     (cfg_sq_tag_resv),
      .sts_sq_head         (sts_sq_head),
      .cfg_cq_base         (cfg_cq_base),
      .cfg_cq_size         (cfg_cq_size),
      .cfg_cq_head         (cfg_cq_head),
      .rg_cq_db            (rg_cq_db),
      .sts_cq_tail         (sts_cq_tail),
      .sts_cq_phase        (sts_cq_phase),
      .sts_cq_lost         (sts_cq_lost),
      .cfg_abort_cid       (cfg_abort_cid),
      .rg_abort_valid      (rg_abort_valid),
      .sts_abort_busy      (sts_abort_busy),
      .sts_abort_found     (sts_abort_found),
      .ev_cmpl             (ev_cmpl),
      .ev_fetch_err        (ev_fetch_err),
      .ev_host_rd_err      (ev_host_rd_err),
      .ev_host_wr_err      (ev_host_wr_err),
      .ev_cpl_wr_err       (ev_cpl_wr_err),
      .ev_uncorr           (ev_uncorr),
      .ev_pe_fail          (ev_pe_fail),
      .ev_timeout          (ev_timeout),
      .ev_die_offline      (ev_die_offline),
      .ev_wcrc_err         (ev_wcrc_err),
      .ev_invalid          (ev_invalid),
      .cfg_mp_en           (cfg_mp_en),
      .cfg_cache_en        (cfg_cache_en),
      .cfg_susp_en         (cfg_susp_en),
      .cfg_pair_hold       (cfg_pair_hold),
      .cfg_age_limit       (cfg_age_limit),
      .cfg_susp_reads      (cfg_susp_reads),
      .cfg_susp_time       (cfg_susp_time),
      .cfg_to_read         (cfg_to_read),
      .cfg_to_prog         (cfg_to_prog),
      .cfg_to_erase        (cfg_to_erase),
      .cfg_to_other        (cfg_to_other),
      .cfg_retry_max       (cfg_retry_max),
      .cfg_opc_suspend     (cfg_opc_suspend),
      .cfg_opc_resume      (cfg_opc_resume),
      .cfg_feat_read_offset(cfg_feat_read_offset),
      .cfg_stat_susp_bit   (cfg_stat_susp_bit),
      .cfg_t_wb            (cfg_t_wb),
      .cfg_t_whr           (cfg_t_whr),
      .cfg_t_adl           (cfg_t_adl),
      .cfg_t_ccs           (cfg_t_ccs),
      .cfg_t_rhw           (cfg_t_rhw),
      .cfg_t_rr            (cfg_t_rr),
      .cfg_t_feat          (cfg_t_feat),
      .cfg_t_rst           (cfg_t_rst),
      .cfg_t_susp          (cfg_t_susp),
      .cfg_poll_mode       (cfg_poll_mode),
      .cfg_poll_interval   (cfg_poll_interval),
      .cfg_bf_max_iter     (cfg_bf_max_iter),
      .cfg_bf_thr_w        (cfg_bf_thr_w),
      .cfg_bf_thr_t        (cfg_bf_thr_t),
      .cfg_ms_max_iter     (cfg_ms_max_iter),
      .cfg_ms_offset       (cfg_ms_offset),
      .cfg_ms_hard_mag     (cfg_ms_hard_mag),
      .cfg_ms_soft_mag     (cfg_ms_soft_mag),
      .cfg_soft_llr        (cfg_soft_llr),
      .cfg_retry_steps     (cfg_retry_steps),
      .cfg_soft_set        (cfg_soft_set),
      .cfg_retry_set       (cfg_retry_set),
      .ctab_wr_valid       (ctab_wr_valid),
      .ctab_wr_code        (ctab_wr_code),
      .ctab_wr_addr        (ctab_wr_addr),
      .ctab_wr_data        (ctab_wr_data),
      .ctab_hold           (ctab_hold),
      .code_busy           (code_busy_any),
      .code_reject         (ms_code_reject),
      .rg_code_loaded      (rg_code_loaded),
      .cfg_bch_t           (cfg_bch_t),
      .cfg_bch_en          (cfg_bch_en),
      .sts_bch_queue       (sts_bch_queue),
      .ev_bch_nz           (ev_bch_nz),
      .ev_bch_corr         (ev_bch_corr),
      .ev_bch_fail         (ev_bch_fail),
      .ev_bch_nerr         (ev_bch_nerr),
      .qm_log_valid        (qm_log_valid),
      .qm_log_ready        (qm_log_ready),
      .qm_log_data         (qm_log_data),
      .rg_perf_clear       (rg_perf_clear),
      .ph_perf_word        (ph_perf_word),
      .ms_edges_used       (ms_edges_used),
      .ms_edges_offered    (ms_edges_offered),
      .rc_ev_tier          (rc_ev_tier),
      .rc_ev_uncorr        (rc_ev_uncorr),
      .qm_cnt_valid        (qm_cnt_valid),
      .qm_cnt_die          (qm_cnt_die),
      .qm_cnt_kind         (qm_cnt_kind),
      .ph_pause            (ph_pause),
      .sd_perf_susp_valid  (sd_perf_susp_valid),
      .sd_perf_susp_die    (sd_perf_susp_die),
      .sd_perf_susp_cross  (sd_perf_susp_cross),
      .cs_die_state        (cs_die_state),
      .cfg_rlt_num         (cfg_rlt_num),
      .cfg_rlt_tie_hi      (cfg_rlt_tie_hi),
      .cfg_rlt_trk_en      (cfg_rlt_trk_en),
      .cfg_rlt_retry_upd   (cfg_rlt_retry_upd),
      .cfg_rlt_set         (cfg_rlt_set),
      .cfg_rlt_sel_die     (cfg_rlt_sel_die),
      .cfg_rlt_sel_grp     (cfg_rlt_sel_grp),
      .rg_rlt_clr          (rg_rlt_clr),
      .rg_rlt_trk_wr       (rg_rlt_trk_wr),
      .rg_rlt_trk_wdata    (rg_rlt_trk_wdata),
      .sts_rlt_trk         (sts_rlt_trk),
      .cfg_xor_en          (cfg_xor_en),
      .sts_xor_ctx_state   (sts_xor_ctx_state),
      .sts_xor_err_cnt     (sts_xor_err_cnt),
      .sts_xor_reb_cnt     (sts_xor_reb_cnt),
      .sts_xor_rb_busy     (sts_xor_rb_busy)
  );

  // ============================================================================================
  // Read-level tracking: the tracked-offset tables sit in the channel sequencers (die = {channel,
  // chip enable}); the register selection, the register write and the update on retry success
  // go to the channel of their die.
  // ============================================================================================
  wire                  rc_rlt_upd_valid;
  wire [     DIE_W-1:0] rc_rlt_upd_die;
  wire [           3:0] rc_rlt_upd_grp;
  wire [           2:0] rc_rlt_upd_step;
  wire [  NUM_CH*4-1:0] cs_rlt_sel_ent;
  wire                  rl_sel_in_range;
  wire [     DIE_W-1:0] rl_sel_die;
  wire [DIE_W-CE_W-1:0] rl_sel_ch;

  assign rl_sel_in_range = ({24'd0, cfg_rlt_sel_die} < NDIE);
  assign rl_sel_die      = cfg_rlt_sel_die[DIE_W-1:0];
  assign rl_sel_ch       = rl_sel_die[DIE_W-1:CE_W];
  assign sts_rlt_trk     = rl_sel_in_range ? cs_rlt_sel_ent[rl_sel_ch*4+:4] : 4'd0;

  // ============================================================================================
  // AXI master
  // ============================================================================================
  bnf_axi_mst #(
      .AXI_DW (AXI_DW),
      .AXI_IDW(AXI_IDW),
      .AXI_AW (AXI_AW)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .qf_ar_valid  (qf_ar_valid),
      .qf_ar_ready  (qf_ar_ready),
      .qf_ar_id     (qf_ar_id),
      .qf_ar_addr   (qf_ar_addr),
      .qf_ar_len    (qf_ar_len),
      .qf_r_valid   (qf_r_valid),
      .qf_r_ready   (qf_r_ready),
      .qf_r_id      (qf_r_id),
      .qf_r_data    (qf_r_data),
      .qf_r_resp    (qf_r_resp),
      .qf_r_last    (qf_r_last),
      .dh_ar_valid  (xm_ar_valid),
      .dh_ar_ready  (xm_ar_ready),
      .dh_ar_id     (xm_ar_id),
      .dh_ar_addr   (xm_ar_addr),
      .dh_ar_len    (xm_ar_len),
      .dh_r_valid   (xm_r_valid),
      .dh_r_ready   (xm_r_ready),
      .dh_r_id      (xm_r_id),
      .dh_r_data    (xm_r_data),
      .dh_r_resp    (xm_r_resp),
      .dh_r_last    (xm_r_last),
      .qc_aw_valid  (qc_aw_valid),
      .qc_aw_ready  (qc_aw_ready),
      .qc_aw_id     (qc_aw_id),
      .qc_aw_addr   (qc_aw_addr),
      .qc_aw_len    (qc_aw_len),
      .qc_w_valid   (qc_w_valid),
      .qc_w_ready   (qc_w_ready),
      .qc_w_data    (qc_w_data),
      .qc_w_strb    (qc_w_strb),
      .qc_w_last    (qc_w_last),
      .qc_b_valid   (qc_b_valid),
      .qc_b_ready   (qc_b_ready),
      .qc_b_id      (qc_b_id),
      .qc_b_resp    (qc_b_resp),
      .ds_aw_valid  (ds_aw_valid),
      .ds_aw_ready  (ds_aw_ready),
      .ds_aw_id     (ds_aw_id),
      .ds_aw_addr   (ds_aw_addr),
      .ds_aw_len    (ds_aw_len),
      .ds_w_valid   (ds_w_valid),
      .ds_w_ready   (ds_w_ready),
      .ds_w_data    (ds_w_data),
      .ds_w_strb    (ds_w_strb),
      .ds_w_last    (ds_w_last),
      .ds_b_valid   (ds_b_valid),
      .ds_b_ready   (ds_b_ready),
      .ds_b_id      (ds_b_id),
      .ds_b_resp    (ds_b_resp),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // ============================================================================================
  // Queue manager
  // ============================================================================================
  bnf_qm #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .PREFETCH   (PREFETCH),
      .AXI_DW     (AXI_DW),
      .AXI_IDW    (AXI_IDW),
      .AXI_AW     (AXI_AW),
      .NUM_CODES  (NUM_CODES),
      .XOR_CTX    (XOR_CTX)
  ) u_qm (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .cfg_enable     (cfg_enable),
      .cfg_cw_per_page(cfg_cw_per_page),
      .cfg_sq_base    (cfg_sq_base),
      .cfg_sq_size    (cfg_sq_size),
      .cfg_sq_tail    (cfg_sq_tail),
      .cfg_sq_weight  (cfg_sq_weight),
      .cfg_sq_tag_resv(cfg_sq_tag_resv),
      .cfg_cq_base    (cfg_cq_base),
      .cfg_cq_size    (cfg_cq_size),
      .cfg_cq_head    (cfg_cq_head),
      .rg_abort_valid (rg_abort_valid),
      .cfg_abort_cid  (cfg_abort_cid),
      .rg_code_loaded (rg_code_loaded),
      .cfg_xor_en     (cfg_xor_en),
      .sts_sq_head    (sts_sq_head),
      .sts_cq_tail    (sts_cq_tail),
      .sts_cq_phase   (sts_cq_phase),
      .sts_cq_lost    (sts_cq_lost),
      .sts_abort_busy (sts_abort_busy),
      .sts_abort_found(sts_abort_found),
      .ev_cmpl        (ev_cmpl),
      .ev_fetch_err   (ev_fetch_err),
      .ev_host_rd_err (ev_host_rd_err),
      .ev_host_wr_err (ev_host_wr_err),
      .ev_cpl_wr_err  (ev_cpl_wr_err),
      .ev_uncorr      (ev_uncorr),
      .ev_pe_fail     (ev_pe_fail),
      .ev_timeout     (ev_timeout),
      .ev_die_offline (ev_die_offline),
      .ev_wcrc_err    (ev_wcrc_err),
      .ev_invalid     (ev_invalid),
      .qm_log_valid   (qm_log_valid),
      .qm_log_ready   (qm_log_ready),
      .qm_log_data    (qm_log_data),
      .qm_cnt_valid   (qm_cnt_valid),
      .qm_cnt_die     (qm_cnt_die),
      .qm_cnt_kind    (qm_cnt_kind),
      .qf_ar_valid    (qf_ar_valid),
      .qf_ar_ready    (qf_ar_ready),
      .qf_ar_id       (qf_ar_id),
      .qf_ar_addr     (qf_ar_addr),
      .qf_ar_len      (qf_ar_len),
      .qf_r_valid     (qf_r_valid),
      .qf_r_ready     (qf_r_ready),
      .qf_r_id        (qf_r_id),
      .qf_r_data      (qf_r_data),
      .qf_r_resp      (qf_r_resp),
      .qf_r_last      (qf_r_last),
      .qc_aw_valid    (qc_aw_valid),
      .qc_aw_ready    (qc_aw_ready),
      .qc_aw_id       (qc_aw_id),
      .qc_aw_addr     (qc_aw_addr),
      .qc_aw_len      (qc_aw_len),
      .qc_w_valid     (qc_w_valid),
      .qc_w_ready     (qc_w_ready),
      .qc_w_data      (qc_w_data),
      .qc_w_strb      (qc_w_strb),
      .qc_w_last      (qc_w_last),
      .qc_b_valid     (qc_b_valid),
      .qc_b_ready     (qc_b_ready),
      .qc_b_id        (qc_b_id),
      .qc_b_resp      (qc_b_resp),
      .qm_cmd_valid   (qm_cmd_valid),
      .qm_cmd_ready   (qm_cmd_ready),
      .qm_cmd_tag     (qm_cmd_tag),
      .qm_cmd_ring    (qm_cmd_ring),
      .qm_cmd_kind    (qm_cmd_kind),
      .qm_cmd_die     (qm_cmd_die),
      .qm_cmd_row     (qm_cmd_row),
      .qm_cmd_cw_start(qm_cmd_cw_start),
      .qm_cmd_cw_cnt  (qm_cmd_cw_cnt),
      .qm_cmd_code    (qm_cmd_code),
      .qm_cmd_faddr   (qm_cmd_faddr),
      .qm_cmd_fdata   (qm_cmd_fdata),
      .qm_cmd_nopair  (qm_cmd_nopair),
      .qm_cmd_nocache (qm_cmd_nocache),
      .sd_done_valid  (sd_done_valid),
      .sd_done_ready  (sd_done_ready),
      .sd_done_tag    (sd_done_tag),
      .sd_done_status (sd_done_status),
      .sd_done_data   (sd_done_data),
      .qm_h2s_valid   (qm_h2s_valid),
      .qm_h2s_ready   (qm_h2s_ready),
      .qm_h2s_tag     (qm_h2s_tag),
      .qm_h2s_daddr   (qm_h2s_daddr),
      .qm_h2s_maddr   (qm_h2s_maddr),
      .qm_h2s_cw_cnt  (qm_h2s_cw_cnt),
      .qm_h2s_code    (qm_h2s_code),
      .qm_h2s_xmode   (qm_h2s_xmode),
      .qm_h2s_xctx    (qm_h2s_xctx),
      .qm_h2s_xcnt    (qm_h2s_xcnt),
      .ds_tt_tag      (ds_tt_tag),
      .qm_tt_daddr    (qm_tt_daddr),
      .qm_tt_maddr    (qm_tt_maddr),
      .qm_tt_cw_start (qm_tt_cw_start),
      .qm_tt_aborted  (qm_tt_aborted),
      .rc_cw_valid    (rc_cw_valid),
      .rc_cw_ready    (rc_cw_ready),
      .rc_cw_tag      (rc_cw_tag),
      .rc_cw_cw       (rc_cw_cw),
      .rc_cw_status   (rc_cw_status),
      .rc_cw_tier     (rc_cw_tier),
      .rc_cw_iter     (rc_cw_iter),
      .rc_cw_flips    (rc_cw_flips),
      .rc_cw_retry    (rc_cw_retry),
      .rc_cw_crc_err  (rc_cw_crc_err),
      .rc_cw_bch      (rc_cw_bch),
      .qm_abort_valid (qm_abort_valid),
      .qm_abort_tag   (qm_abort_tag),
      .rj_valid       (rj_valid),
      .rj_full        (rj_full),
      .rj_tag         (rj_tag),
      .rj_ring        (rj_ring),
      .rj_cws         (rj_cws),
      .rj_cwc         (rj_cwc),
      .rj_len         (rj_len),
      .rj_list        (rj_list),
      .rj_nopair      (rj_nopair),
      .rj_nocache     (rj_nocache),
      .mr_valid       (mr_valid),
      .mr_take        (mr_take),
      .mr_tag         (mr_tag),
      .mr_ring        (mr_ring),
      .mr_die         (mr_die),
      .mr_row         (mr_row),
      .mr_cws         (mr_cws),
      .mr_cwc         (mr_cwc),
      .mr_code        (mr_code),
      .mr_nopair      (mr_nopair),
      .mr_nocache     (mr_nocache),
      .xr_member_vec  (xr_member_vec),
      .xr_rb_vec      (xr_rb_vec),
      .xr_midx        (xr_midx),
      .qm_ab_aborted  (qm_ab_aborted),
      .qm_pc_open     (qm_pc_open),
      .xa_valid       (xa_valid),
      .xa_ready       (xa_ready),
      .xa_tag         (xa_tag),
      .mc_valid       (mc_valid),
      .mc_tag         (mc_tag),
      .mc_status      (mc_status),
      .mc_word1       (mc_word1),
      .rc_taken       (rc_taken),
      .rc_status      (rc_status),
      .xd_valid       (xd_valid),
      .xd_ready       (xd_ready),
      .xd_tag         (xd_tag),
      .xd_status      (xd_status),
      .xc_valid       (xc_valid),
      .xc_ready       (xc_ready),
      .xc_tag         (xc_tag),
      .xc_cw          (xc_cw),
      .xc_status      (xc_status),
      .xc_tier        (xc_tier),
      .xc_iter        (xc_iter),
      .xc_flips       (xc_flips),
      .xc_retry       (xc_retry),
      .xc_crc         (xc_crc)
  );

  // ============================================================================================
  // Die scheduler
  // ============================================================================================
  bnf_sched #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_PLANES (NUM_PLANES),
      .NUM_TAGS   (NUM_TAGS),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .cfg_enable        (cfg_enable),
      .cfg_mp_en         (cfg_mp_en),
      .cfg_cache_en      (cfg_cache_en),
      .cfg_susp_en       (cfg_susp_en),
      .cfg_pair_hold     (cfg_pair_hold),
      .cfg_age_limit     (cfg_age_limit),
      .cfg_susp_reads    (cfg_susp_reads),
      .cfg_susp_time     (cfg_susp_time),
      .qm_cmd_valid      (qm_cmd_valid),
      .qm_cmd_ready      (qm_cmd_ready),
      .qm_cmd_tag        (qm_cmd_tag),
      .qm_cmd_ring       (qm_cmd_ring),
      .qm_cmd_kind       (qm_cmd_kind),
      .qm_cmd_die        (qm_cmd_die),
      .qm_cmd_row        (qm_cmd_row),
      .qm_cmd_cw_start   (qm_cmd_cw_start),
      .qm_cmd_cw_cnt     (qm_cmd_cw_cnt),
      .qm_cmd_code       (qm_cmd_code),
      .qm_cmd_faddr      (qm_cmd_faddr),
      .qm_cmd_fdata      (qm_cmd_fdata),
      .qm_cmd_nopair     (qm_cmd_nopair),
      .qm_cmd_nocache    (qm_cmd_nocache),
      .sd_done_valid     (sd_done_valid),
      .sd_done_ready     (sd_done_ready),
      .sd_done_tag       (sd_done_tag),
      .sd_done_status    (sd_done_status),
      .sd_done_data      (sd_done_data),
      .dh_stg_valid      (dh_stg_valid),
      .dh_stg_ready      (dh_stg_ready),
      .dh_stg_tag        (dh_stg_tag),
      .dh_stg_cw         (dh_stg_cw),
      .dh_stg_slot       (dh_stg_slot),
      .dh_stg_err        (dh_stg_err),
      .dh_stg_sinc       (dh_stg_sinc),
      .sd_free_valid     (sd_free_valid),
      .sd_free_ready     (sd_free_ready),
      .sd_free_slot      (sd_free_slot),
      .rc_rd_valid       (rc_rd_valid),
      .rc_rd_ready       (rc_rd_ready),
      .rc_rd_tag         (rc_rd_tag),
      .rc_rd_ctx         (rc_rd_ctx),
      .rc_rd_die         (rc_rd_die),
      .rc_rd_row         (rc_rd_row),
      .rc_rd_cw          (rc_rd_cw),
      .rc_rd_code        (rc_rd_code),
      .rc_rd_oset        (rc_rd_oset),
      .rc_rd_soft        (rc_rd_soft),
      .sd_rd_drop_valid  (sd_rd_drop_valid),
      .sd_rd_drop_ready  (sd_rd_drop_ready),
      .sd_rd_drop_ctx    (sd_rd_drop_ctx),
      .sd_rd_drop_status (sd_rd_drop_status),
      .qm_abort_valid    (qm_abort_valid),
      .qm_abort_tag      (qm_abort_tag),
      .sd_op_valid       (sd_op_valid),
      .sd_op_ready       (sd_op_ready),
      .sd_op_kind        (sd_op_kind),
      .sd_op_ce          (sd_op_ce),
      .sd_op_tag         (sd_op_tag),
      .sd_op_row         (sd_op_row),
      .sd_op_cw_start    (sd_op_cw_start),
      .sd_op_cw_cnt      (sd_op_cw_cnt),
      .sd_op_code        (sd_op_code),
      .sd_op_oset        (sd_op_oset),
      .sd_op_nreads      (sd_op_nreads),
      .sd_op_rctx        (sd_op_rctx),
      .sd_op_rctx_vld    (sd_op_rctx_vld),
      .sd_op_faddr       (sd_op_faddr),
      .sd_op_fdata       (sd_op_fdata),
      .sd_op_slots       (sd_op_slots),
      .sd_op_cache       (sd_op_cache),
      .sd_op_nrow        (sd_op_nrow),
      .sd_op_nrow_vld    (sd_op_nrow_vld),
      .sd_op_mp          (sd_op_mp),
      .sd_op_tag2        (sd_op_tag2),
      .sd_op_row2        (sd_op_row2),
      .sd_op_cw_start2   (sd_op_cw_start2),
      .sd_op_cw_cnt2     (sd_op_cw_cnt2),
      .sd_op_slots2      (sd_op_slots2),
      .cs_ctx_busy       (cs_ctx_busy),
      .sd_rr_wait        (sd_rr_wait),
      .sd_rd_wait        (sd_rd_wait),
      .cs_done_valid     (cs_done_valid),
      .cs_done_ready     (cs_done_ready),
      .cs_done_ce        (cs_done_ce),
      .cs_done_kind      (cs_done_kind),
      .cs_done_tag       (cs_done_tag),
      .cs_done_tag2      (cs_done_tag2),
      .cs_done_mp        (cs_done_mp),
      .cs_done_status    (cs_done_status),
      .cs_done_data      (cs_done_data),
      .cs_done_offline   (cs_done_offline),
      .cs_done_susp_done (cs_done_susp_done),
      .rc_cw_valid       (rc_cw_valid),
      .rc_cw_ready       (rc_cw_ready),
      .rc_cw_tag         (rc_cw_tag),
      .sd_perf_susp_valid(sd_perf_susp_valid),
      .sd_perf_susp_die  (sd_perf_susp_die),
      .sd_perf_susp_cross(sd_perf_susp_cross)
  );

  // ============================================================================================
  // Channels: sequencer and PHY adapter per channel
  // ============================================================================================
  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_ch
      wire                   cs_uop_valid;
      wire                   cs_uop_ready;
      wire [            2:0] cs_uop_type;
      wire [       CE_W-1:0] cs_uop_ce;
      wire [           15:0] cs_uop_arg;
      wire                   cs_uop_sink;
      wire [     SLOT_W-1:0] cs_uop_slot;
      wire [      TAG_W-1:0] cs_uop_tag;
      wire [            2:0] cs_uop_cw;
      wire [           19:0] cs_uop_row;
      wire [            1:0] cs_uop_code;
      wire [      CTX_W-1:0] cs_uop_rctx;
      wire                   cs_uop_rctx_vld;
      wire                   cs_free_valid;
      wire                   cs_free_ready;
      wire [     SLOT_W-1:0] cs_free_slot;
      wire                   ph_st_valid;
      wire [           15:0] ph_st_data;
      wire                   ph_sync_valid;
      wire [       CE_W-1:0] ph_sync_ce;
      wire                   ph_crc_valid;
      wire                   ph_crc_ok;
      wire [DIES_PER_CH-1:0] ph_rb_n;
      wire                   cs_uop_sweep;
      // read-level tracking requests of this channel's dies
      localparam [DIE_W-CE_W-1:0] CH_ID = c;
      wire rl_upd_here;
      wire rl_wr_here;
      assign rl_upd_here = rc_rlt_upd_valid && (rc_rlt_upd_die[DIE_W-1:CE_W] == CH_ID);
      assign rl_wr_here  = rg_rlt_trk_wr && rl_sel_in_range && (rl_sel_ch == CH_ID);

      bnf_chseq #(
          .DIES_PER_CH(DIES_PER_CH),
          .NUM_TAGS   (NUM_TAGS),
          .BUF_SLOTS  (BUF_SLOTS),
          .NUM_CODES  (NUM_CODES)
      ) u_chseq (
          .clk                 (clk),
          .rst_n               (rst_n_sync),
          .sd_op_valid         (sd_op_valid[c]),
          .sd_op_ready         (sd_op_ready[c]),
          .sd_op_kind          (sd_op_kind[c*4+:4]),
          .sd_op_ce            (sd_op_ce[c*CE_W+:CE_W]),
          .sd_op_tag           (sd_op_tag[c*TAG_W+:TAG_W]),
          .sd_op_row           (sd_op_row[c*20+:20]),
          .sd_op_cw_start      (sd_op_cw_start[c*3+:3]),
          .sd_op_cw_cnt        (sd_op_cw_cnt[c*4+:4]),
          .sd_op_code          (sd_op_code[c*2+:2]),
          .sd_op_oset          (sd_op_oset[c*4+:4]),
          .sd_op_nreads        (sd_op_nreads[c*2+:2]),
          .sd_op_rctx          (sd_op_rctx[c*CTX_W+:CTX_W]),
          .sd_op_rctx_vld      (sd_op_rctx_vld[c]),
          .sd_op_faddr         (sd_op_faddr[c*8+:8]),
          .sd_op_fdata         (sd_op_fdata[c*32+:32]),
          .sd_op_slots         (sd_op_slots[c*8*SLOT_W+:8*SLOT_W]),
          .sd_op_cache         (sd_op_cache[c*2+:2]),
          .sd_op_mp            (sd_op_mp[c]),
          .sd_op_tag2          (sd_op_tag2[c*TAG_W+:TAG_W]),
          .sd_op_row2          (sd_op_row2[c*20+:20]),
          .sd_op_cw_start2     (sd_op_cw_start2[c*3+:3]),
          .sd_op_cw_cnt2       (sd_op_cw_cnt2[c*4+:4]),
          .sd_op_slots2        (sd_op_slots2[c*8*SLOT_W+:8*SLOT_W]),
          .sd_op_nrow          (sd_op_nrow[c*20+:20]),
          .sd_op_nrow_vld      (sd_op_nrow_vld[c]),
          .cs_ctx_busy         (cs_ctx_busy[c*DIES_PER_CH+:DIES_PER_CH]),
          .sd_rr_wait          (sd_rr_wait[c*DIES_PER_CH+:DIES_PER_CH]),
          .sd_rd_wait          (sd_rd_wait[c*DIES_PER_CH+:DIES_PER_CH]),
          .cs_die_state        (cs_die_state[c*DIES_PER_CH*16+:DIES_PER_CH*16]),
          .cs_done_valid       (cs_done_valid[c]),
          .cs_done_ready       (cs_done_ready[c]),
          .cs_done_ce          (cs_done_ce[c*CE_W+:CE_W]),
          .cs_done_kind        (cs_done_kind[c*4+:4]),
          .cs_done_tag         (cs_done_tag[c*TAG_W+:TAG_W]),
          .cs_done_tag2        (cs_done_tag2[c*TAG_W+:TAG_W]),
          .cs_done_mp          (cs_done_mp[c]),
          .cs_done_status      (cs_done_status[c*8+:8]),
          .cs_done_data        (cs_done_data[c*32+:32]),
          .cs_done_offline     (cs_done_offline[c]),
          .cs_done_susp_done   (cs_done_susp_done[c]),
          .cs_uop_valid        (cs_uop_valid),
          .cs_uop_ready        (cs_uop_ready),
          .cs_uop_type         (cs_uop_type),
          .cs_uop_ce           (cs_uop_ce),
          .cs_uop_arg          (cs_uop_arg),
          .cs_uop_sink         (cs_uop_sink),
          .cs_uop_slot         (cs_uop_slot),
          .cs_uop_tag          (cs_uop_tag),
          .cs_uop_cw           (cs_uop_cw),
          .cs_uop_row          (cs_uop_row),
          .cs_uop_code         (cs_uop_code),
          .cs_uop_rctx         (cs_uop_rctx),
          .cs_uop_rctx_vld     (cs_uop_rctx_vld),
          .cs_uop_sweep        (cs_uop_sweep),
          .cs_free_valid       (cs_free_valid),
          .cs_free_ready       (cs_free_ready),
          .cs_free_slot        (cs_free_slot),
          .ph_st_valid         (ph_st_valid),
          .ph_st_data          (ph_st_data),
          .ph_sync_valid       (ph_sync_valid),
          .ph_sync_ce          (ph_sync_ce),
          .ph_crc_valid        (ph_crc_valid),
          .ph_crc_ok           (ph_crc_ok),
          .ph_rb_n             (ph_rb_n),
          .cs_alloc_valid      (cs_alloc_valid[c]),
          .cs_alloc_ready      (cs_alloc_ready[c]),
          .cs_alloc_pool       (cs_alloc_pool[c]),
          .cs_alloc_n          (cs_alloc_n[c*4+:4]),
          .cs_agnt_valid       (cs_agnt_valid[c]),
          .cs_rc_alloc_valid   (cs_rc_alloc_valid[c]),
          .cs_rc_alloc_ready   (cs_rc_alloc_ready[c]),
          .cs_rc_alloc_n       (cs_rc_alloc_n[c*4+:4]),
          .cs_rc_agnt_valid    (cs_rc_agnt_valid[c]),
          .cs_agnt_slot        (cs_agnt_slot[c*SLOT_W+:SLOT_W]),
          .ctab_wr_valid       (ctab_wr_valid),
          .ctab_wr_code        (ctab_wr_code),
          .ctab_wr_addr        (ctab_wr_addr),
          .ctab_wr_data        (ctab_wr_data),
          .ctab_hold           (ctab_hold),
          .cs_code_busy        (cs_code_busy[c*NUM_CODES+:NUM_CODES]),
          .cfg_t_wb            (cfg_t_wb[c*8+:8]),
          .cfg_t_whr           (cfg_t_whr[c*8+:8]),
          .cfg_t_adl           (cfg_t_adl[c*8+:8]),
          .cfg_t_ccs           (cfg_t_ccs[c*8+:8]),
          .cfg_t_rhw           (cfg_t_rhw[c*8+:8]),
          .cfg_t_rr            (cfg_t_rr[c*8+:8]),
          .cfg_t_feat          (cfg_t_feat[c*16+:16]),
          .cfg_t_rst           (cfg_t_rst[c*16+:16]),
          .cfg_t_susp          (cfg_t_susp[c*16+:16]),
          .cfg_poll_mode       (cfg_poll_mode[c]),
          .cfg_poll_interval   (cfg_poll_interval[c*16+:16]),
          .cfg_to_read         (cfg_to_read),
          .cfg_to_prog         (cfg_to_prog),
          .cfg_to_erase        (cfg_to_erase),
          .cfg_to_other        (cfg_to_other),
          .cfg_retry_max       (cfg_retry_max),
          .cfg_opc_suspend     (cfg_opc_suspend),
          .cfg_opc_resume      (cfg_opc_resume),
          .cfg_feat_read_offset(cfg_feat_read_offset),
          .cfg_stat_susp_bit   (cfg_stat_susp_bit),
          .cfg_retry_set       (cfg_retry_set),
          .cfg_soft_set        (cfg_soft_set),
          .rl_upd_valid        (rl_upd_here),
          .rl_upd_ce           (rc_rlt_upd_die[CE_W-1:0]),
          .rl_upd_grp          (rc_rlt_upd_grp),
          .rl_upd_step         (rc_rlt_upd_step),
          .rl_clr              (rg_rlt_clr),
          .rl_wr_valid         (rl_wr_here),
          .rl_sel_ce           (rl_sel_die[CE_W-1:0]),
          .rl_sel_grp          (cfg_rlt_sel_grp),
          .rl_wr_ent           (rg_rlt_trk_wdata),
          .rl_sel_ent          (cs_rlt_sel_ent[c*4+:4]),
          .cfg_rlt_trk_en      (cfg_rlt_trk_en),
          .cfg_rlt_retry_upd   (cfg_rlt_retry_upd),
          .cfg_rlt_num         (cfg_rlt_num),
          .cfg_rlt_set         (cfg_rlt_set),
          .rl_sw_wr_valid      (sw_wr_valid[c]),
          .rl_sw_wr_ce         (sw_wr_ce),
          .rl_sw_wr_grp        (sw_wr_grp),
          .rl_sw_wr_idx        (sw_wr_idx),
          .qm_abort_valid      (qm_abort_valid),
          .qm_abort_tag        (qm_abort_tag),
          .cs_sw_start         (cs_sw_start[c]),
          .cs_sw_go            (cs_sw_go[c]),
          .cs_sw_ce            (cs_sw_ce[c*CE_W+:CE_W]),
          .cs_sw_grp           (cs_sw_grp[c*4+:4]),
          .cs_sw_n             (cs_sw_n[c*4+:4]),
          .cs_sw_apply         (cs_sw_apply[c]),
          .cs_sw_tag           (cs_sw_tag[c*TAG_W+:TAG_W]),
          .sw_res_valid        (sw_res_valid[c]),
          .sw_res_status       (sw_res_status),
          .sw_res_w1           (sw_res_w1)
      );

      bnf_phy_adapter #(
          .DIES_PER_CH(DIES_PER_CH),
          .NUM_TAGS   (NUM_TAGS),
          .BUF_SLOTS  (BUF_SLOTS),
          .AXI_DW     (AXI_DW),
          .Z_MAX      (Z_MAX),
          .BC_MAX     (BC_MAX)
      ) u_phy (
          .clk            (clk),
          .rst_n          (rst_n_sync),
          .test_mode      (test_mode),
          .phy_clk        (phy_clk[c]),
          .phy_rst_n      (phy_rst_n[c]),
          .phy_cle        (phy_cle[c]),
          .phy_ale        (phy_ale[c]),
          .phy_wen        (phy_wen[c]),
          .phy_ren        (phy_ren[c]),
          .phy_dout       (phy_dout[c*16+:16]),
          .phy_din        (phy_din[c*16+:16]),
          .phy_din_valid  (phy_din_valid[c]),
          .phy_ce_n       (phy_ce_n[c*DIES_PER_CH+:DIES_PER_CH]),
          .phy_rb_n       (phy_rb_n[c*DIES_PER_CH+:DIES_PER_CH]),
          .cs_uop_valid   (cs_uop_valid),
          .cs_uop_ready   (cs_uop_ready),
          .cs_uop_type    (cs_uop_type),
          .cs_uop_ce      (cs_uop_ce),
          .cs_uop_arg     (cs_uop_arg),
          .cs_uop_sink    (cs_uop_sink),
          .cs_uop_slot    (cs_uop_slot),
          .cs_uop_tag     (cs_uop_tag),
          .cs_uop_cw      (cs_uop_cw),
          .cs_uop_row     (cs_uop_row),
          .cs_uop_code    (cs_uop_code),
          .cs_uop_rctx    (cs_uop_rctx),
          .cs_uop_rctx_vld(cs_uop_rctx_vld),
          .cs_uop_sweep   (cs_uop_sweep),
          .cs_free_valid  (cs_free_valid),
          .cs_free_ready  (cs_free_ready),
          .cs_free_slot   (cs_free_slot),
          .ph_st_valid    (ph_st_valid),
          .ph_st_data     (ph_st_data),
          .ph_sync_valid  (ph_sync_valid),
          .ph_sync_ce     (ph_sync_ce),
          .ph_crc_valid   (ph_crc_valid),
          .ph_crc_ok      (ph_crc_ok),
          .ph_rb_n        (ph_rb_n),
          .ph_perf_word   (ph_perf_word[c]),
          .ph_pause       (ph_pause[c]),
          .ph_rreq_valid  (ph_rreq_valid[c]),
          .ph_rreq_ready  (ph_rreq_ready[c]),
          .ph_rreq_slot   (ph_rreq_slot[c*SLOT_W+:SLOT_W]),
          .ph_rreq_word   (ph_rreq_word[c*WORD_W+:WORD_W]),
          .ph_rreq_len    (ph_rreq_len[c*WORD_W+:WORD_W]),
          .ph_rdat_valid  (ph_rdat_valid[c]),
          .ph_rdat_ready  (ph_rdat_ready[c]),
          .ph_rdat_data   (ph_rdat_data[c*AXI_DW+:AXI_DW]),
          .ph_rdat_last   (ph_rdat_last[c]),
          .ph_wr_valid    (ph_wr_valid[c]),
          .ph_wr_ready    (ph_wr_ready[c]),
          .ph_wr_slot     (ph_wr_slot[c*SLOT_W+:SLOT_W]),
          .ph_wr_word     (ph_wr_word[c*WORD_W+:WORD_W]),
          .ph_wr_data     (ph_wr_data[c*AXI_DW+:AXI_DW]),
          .ph_free_valid  (ph_free_valid[c]),
          .ph_free_ready  (ph_free_ready[c]),
          .ph_free_slot   (ph_free_slot[c*SLOT_W+:SLOT_W]),
          .ph_cw_valid    (ph_cw_valid[c]),
          .ph_cw_ready    (ph_cw_ready[c]),
          .ph_cw_tag      (ph_cw_tag[c*TAG_W+:TAG_W]),
          .ph_cw_slot     (ph_cw_slot[c*SLOT_W+:SLOT_W]),
          .ph_cw_cw       (ph_cw_cw[c*3+:3]),
          .ph_cw_code     (ph_cw_code[c*2+:2]),
          .ph_cw_rctx     (ph_cw_rctx[c*CTX_W+:CTX_W]),
          .ph_cw_rctx_vld (ph_cw_rctx_vld[c]),
          .ph_cw_row      (ph_cw_row[c*20+:20]),
          .ph_cw_ce       (ph_cw_ce[c*CE_W+:CE_W]),
          .ph_cw_ones     (ph_cw_ones[c*CNT_W+:CNT_W]),
          .ph_cw_sweep    (ph_cw_sweep[c]),
          .cfg_rand_en    (cfg_rand_en),
          .cfg_rand_seed  (cfg_rand_seed)
      );
    end
  endgenerate

  // ============================================================================================
  // Codeword buffer and DMA
  // ============================================================================================
  bnf_buf #(
      .NUM_CH   (NUM_CH),
      .NUM_BF   (NUM_BF),
      .AXI_DW   (AXI_DW),
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BUF_SLOTS(BUF_SLOTS),
      .BUF_BANKS(BUF_BANKS)
  ) u_buf (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .ph_rreq_valid    (ph_rreq_valid),
      .ph_rreq_ready    (ph_rreq_ready),
      .ph_rreq_slot     (ph_rreq_slot),
      .ph_rreq_word     (ph_rreq_word),
      .ph_rreq_len      (ph_rreq_len),
      .ph_rdat_valid    (ph_rdat_valid),
      .ph_rdat_ready    (ph_rdat_ready),
      .ph_rdat_data     (ph_rdat_data),
      .ph_rdat_last     (ph_rdat_last),
      .ph_wr_valid      (ph_wr_valid),
      .ph_wr_ready      (ph_wr_ready),
      .ph_wr_slot       (ph_wr_slot),
      .ph_wr_word       (ph_wr_word),
      .ph_wr_data       (ph_wr_data),
      .ph_free_valid    (ph_free_valid),
      .ph_free_ready    (ph_free_ready),
      .ph_free_slot     (ph_free_slot),
      .cs_alloc_valid   (cs_alloc_valid),
      .cs_alloc_ready   (cs_alloc_ready),
      .cs_alloc_pool    (cs_alloc_pool),
      .cs_alloc_n       (cs_alloc_n),
      .cs_agnt_valid    (cs_agnt_valid),
      .cs_rc_alloc_valid(cs_rc_alloc_valid),
      .cs_rc_alloc_ready(cs_rc_alloc_ready),
      .cs_rc_alloc_n    (cs_rc_alloc_n),
      .cs_rc_agnt_valid (cs_rc_agnt_valid),
      .cs_agnt_slot     (cs_agnt_slot),
      .enc_rreq_valid   (enc_rreq_valid),
      .enc_rreq_ready   (enc_rreq_ready),
      .enc_rreq_slot    (enc_rreq_slot),
      .enc_rreq_word    (enc_rreq_word),
      .enc_rreq_len     (enc_rreq_len),
      .enc_rdat_valid   (enc_rdat_valid),
      .enc_rdat_ready   (enc_rdat_ready),
      .enc_rdat_data    (enc_rdat_data),
      .enc_rdat_last    (enc_rdat_last),
      .enc_wr_valid     (enc_wr_valid),
      .enc_wr_ready     (enc_wr_ready),
      .enc_wr_slot      (enc_wr_slot),
      .enc_wr_word      (enc_wr_word),
      .enc_wr_data      (enc_wr_data),
      .bf_rreq_valid    (bf_rreq_valid),
      .bf_rreq_ready    (bf_rreq_ready),
      .bf_rreq_slot     (bf_rreq_slot),
      .bf_rreq_word     (bf_rreq_word),
      .bf_rreq_len      (bf_rreq_len),
      .bf_rdat_valid    (bf_rdat_valid),
      .bf_rdat_ready    (bf_rdat_ready),
      .bf_rdat_data     (bf_rdat_data),
      .bf_rdat_last     (bf_rdat_last),
      .bf_wr_valid      (bf_wr_valid),
      .bf_wr_ready      (bf_wr_ready),
      .bf_wr_slot       (bf_wr_slot),
      .bf_wr_word       (bf_wr_word),
      .bf_wr_data       (bf_wr_data),
      .sc0_rreq_valid   (sc0_rreq_valid),
      .sc0_rreq_ready   (sc0_rreq_ready),
      .sc0_rreq_slot    (sc0_rreq_slot),
      .sc0_rreq_word    (sc0_rreq_word),
      .sc0_rreq_len     (sc0_rreq_len),
      .sc0_rdat_valid   (sc0_rdat_valid),
      .sc0_rdat_ready   (sc0_rdat_ready),
      .sc0_rdat_data    (sc0_rdat_data),
      .sc0_rdat_last    (sc0_rdat_last),
      .sc1_rreq_valid   (sc1_rreq_valid),
      .sc1_rreq_ready   (sc1_rreq_ready),
      .sc1_rreq_slot    (sc1_rreq_slot),
      .sc1_rreq_word    (sc1_rreq_word),
      .sc1_rreq_len     (sc1_rreq_len),
      .sc1_rdat_valid   (sc1_rdat_valid),
      .sc1_rdat_ready   (sc1_rdat_ready),
      .sc1_rdat_data    (sc1_rdat_data),
      .sc1_rdat_last    (sc1_rdat_last),
      .sc2_rreq_valid   (sc2_rreq_valid),
      .sc2_rreq_ready   (sc2_rreq_ready),
      .sc2_rreq_slot    (sc2_rreq_slot),
      .sc2_rreq_word    (sc2_rreq_word),
      .sc2_rreq_len     (sc2_rreq_len),
      .sc2_rdat_valid   (sc2_rdat_valid),
      .sc2_rdat_ready   (sc2_rdat_ready),
      .sc2_rdat_data    (sc2_rdat_data),
      .sc2_rdat_last    (sc2_rdat_last),
      .ms_wr_valid      (ms_wr_valid),
      .ms_wr_ready      (ms_wr_ready),
      .ms_wr_slot       (ms_wr_slot),
      .ms_wr_word       (ms_wr_word),
      .ms_wr_data       (ms_wr_data),
      .bc_rreq_valid    (bc_rreq_valid),
      .bc_rreq_ready    (bc_rreq_ready),
      .bc_rreq_slot     (bc_rreq_slot),
      .bc_rreq_word     (bc_rreq_word),
      .bc_rreq_len      (bc_rreq_len),
      .bc_rdat_valid    (bc_rdat_valid),
      .bc_rdat_ready    (bc_rdat_ready),
      .bc_rdat_data     (bc_rdat_data),
      .bc_rdat_last     (bc_rdat_last),
      .bc_wr_valid      (bc_wr_valid),
      .bc_wr_ready      (bc_wr_ready),
      .bc_wr_slot       (bc_wr_slot),
      .bc_wr_word       (bc_wr_word),
      .bc_wr_data       (bc_wr_data),
      .dh_wr_valid      (dh_wr_valid),
      .dh_wr_ready      (dh_wr_ready),
      .dh_wr_slot       (dh_wr_slot),
      .dh_wr_word       (dh_wr_word),
      .dh_wr_data       (dh_wr_data),
      .dh_alloc_valid   (dh_alloc_valid),
      .dh_alloc_ready   (dh_alloc_ready),
      .dh_alloc_pool    (dh_alloc_pool),
      .dh_alloc_n       (dh_alloc_n),
      .dh_agnt_valid    (dh_agnt_valid),
      .dh_agnt_slot     (dh_agnt_slot),
      .dh_free_valid    (dh_free_valid),
      .dh_free_ready    (dh_free_ready),
      .dh_free_slot     (dh_free_slot),
      .ds_rreq_valid    (ds_rreq_valid),
      .ds_rreq_ready    (ds_rreq_ready),
      .ds_rreq_slot     (ds_rreq_slot),
      .ds_rreq_word     (ds_rreq_word),
      .ds_rreq_len      (ds_rreq_len),
      .ds_rdat_valid    (ds_rdat_valid),
      .ds_rdat_ready    (ds_rdat_ready),
      .ds_rdat_data     (ds_rdat_data),
      .ds_rdat_last     (ds_rdat_last),
      .ds_free_valid    (ds_free_valid),
      .ds_free_ready    (ds_free_ready),
      .ds_free_slot     (ds_free_slot),
      .rc_free_valid    (rc_free_valid),
      .rc_free_ready    (rc_free_ready),
      .rc_free_slot     (rc_free_slot),
      .sd_free_valid    (sd_free_valid),
      .sd_free_ready    (sd_free_ready),
      .sd_free_slot     (sd_free_slot),
      .cfg_pool_read_min(cfg_pool_read_min),
      .sts_pool_free    (sts_pool_free)
  );

  bnf_dma #(
      .XOR_CTX  (XOR_CTX),
      .NUM_TAGS (NUM_TAGS),
      .AXI_DW   (AXI_DW),
      .AXI_AW   (AXI_AW),
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BUF_SLOTS(BUF_SLOTS),
      .NUM_CODES(NUM_CODES),
      .BCH_T_MAX(BCH_T_MAX)
  ) u_dma (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .qm_h2s_valid    (qm_h2s_valid),
      .qm_h2s_ready    (qm_h2s_ready),
      .qm_h2s_tag      (qm_h2s_tag),
      .qm_h2s_daddr    (qm_h2s_daddr),
      .qm_h2s_maddr    (qm_h2s_maddr),
      .qm_h2s_cw_cnt   (qm_h2s_cw_cnt),
      .qm_h2s_code     (qm_h2s_code),
      .qm_h2s_xmode    (qm_h2s_xmode),
      .qm_h2s_xctx     (qm_h2s_xctx),
      .qm_h2s_xcnt     (qm_h2s_xcnt),
      .cfg_bch_t       (cfg_bch_t),
      .ctab_hold       (ctab_hold),
      .dh_code_busy    (dh_code_busy),
      .dh_alloc_valid  (dh_alloc_valid),
      .dh_alloc_ready  (dh_alloc_ready),
      .dh_alloc_pool   (dh_alloc_pool),
      .dh_alloc_n      (dh_alloc_n),
      .dh_agnt_valid   (dh_agnt_valid),
      .dh_agnt_slot    (dh_agnt_slot),
      .dh_wr_valid     (dh_wr_valid),
      .dh_wr_ready     (dh_wr_ready),
      .dh_wr_slot      (dh_wr_slot),
      .dh_wr_word      (dh_wr_word),
      .dh_wr_data      (dh_wr_data),
      .dh_free_valid   (dh_free_valid),
      .dh_free_ready   (dh_free_ready),
      .dh_free_slot    (dh_free_slot),
      .dh_ar_valid     (dh_ar_valid),
      .dh_ar_ready     (dh_ar_ready),
      .dh_ar_id        (dh_ar_id),
      .dh_ar_addr      (dh_ar_addr),
      .dh_ar_len       (dh_ar_len),
      .dh_r_valid      (dh_r_valid),
      .dh_r_ready      (dh_r_ready),
      .dh_r_id         (dh_r_id),
      .dh_r_data       (dh_r_data),
      .dh_r_resp       (dh_r_resp),
      .dh_r_last       (dh_r_last),
      .enc_job_valid   (enc_job_valid),
      .enc_job_ready   (enc_job_ready),
      .enc_job_slot    (enc_job_slot),
      .enc_job_code    (enc_job_code),
      .enc_job_tag     (enc_job_tag),
      .enc_done_valid  (enc_done_valid),
      .enc_done_ready  (enc_done_ready),
      .enc_done_slot   (enc_done_slot),
      .enc_done_tag    (enc_done_tag),
      .dh_stg_valid    (dh_stg_valid),
      .dh_stg_ready    (dh_stg_ready),
      .dh_stg_tag      (dh_stg_tag),
      .dh_stg_cw       (dh_stg_cw),
      .dh_stg_slot     (dh_stg_slot),
      .dh_stg_err      (dh_stg_err),
      .dh_stg_sinc     (dh_stg_sinc),
      .dh_xa_valid     (dh_xa_valid),
      .dh_xa_ctx       (dh_xa_ctx),
      .dh_xa_sec       (dh_xa_sec),
      .dh_xa_word      (dh_xa_word),
      .dh_xa_data      (dh_xa_data),
      .dh_xr_req_valid (dh_xr_req_valid),
      .dh_xr_req_ready (dh_xr_req_ready),
      .dh_xr_req_ctx   (dh_xr_req_ctx),
      .dh_xr_req_sec   (dh_xr_req_sec),
      .xs_xr_valid     (xs_xr_valid),
      .xs_xr_ready     (xs_xr_ready),
      .xs_xr_data      (xs_xr_data),
      .xs_xr_last      (xs_xr_last),
      .dh_xe_staged    (dh_xe_staged),
      .dh_xe_staged_ctx(dh_xe_staged_ctx),
      .dh_xe_mfail     (dh_xe_mfail),
      .dh_xe_mfail_ctx (dh_xe_mfail_ctx),
      .dh_xe_clear     (dh_xe_clear),
      .dh_xe_clear_ctx (dh_xe_clear_ctx),
      .dh_xe_sinc      (dh_xe_sinc),
      .dh_xrec_live    (dh_xrec_live),
      .dh_xrec_mode    (dh_xrec_mode),
      .dh_xrec_ctx     (dh_xrec_ctx),
      .xs_count        (xs_count),
      .xs_broken       (xs_broken),
      .rc_s2h_valid    (rc_s2h_valid),
      .rc_s2h_ready    (rc_s2h_ready),
      .rc_s2h_tag      (rc_s2h_tag),
      .rc_s2h_ctx      (rc_s2h_ctx),
      .rc_s2h_slot     (rc_s2h_slot),
      .rc_s2h_cw       (rc_s2h_cw),
      .ds_tt_tag       (ds_tt_tag),
      .qm_tt_daddr     (qm_tt_daddr),
      .qm_tt_maddr     (qm_tt_maddr),
      .qm_tt_cw_start  (qm_tt_cw_start),
      .qm_tt_aborted   (qm_tt_aborted),
      .ds_rreq_valid   (ds_rreq_valid),
      .ds_rreq_ready   (ds_rreq_ready),
      .ds_rreq_slot    (ds_rreq_slot),
      .ds_rreq_word    (ds_rreq_word),
      .ds_rreq_len     (ds_rreq_len),
      .ds_rdat_valid   (ds_rdat_valid),
      .ds_rdat_ready   (ds_rdat_ready),
      .ds_rdat_data    (ds_rdat_data),
      .ds_rdat_last    (ds_rdat_last),
      .ds_free_valid   (ds_free_valid),
      .ds_free_ready   (ds_free_ready),
      .ds_free_slot    (ds_free_slot),
      .ds_aw_valid     (ds_aw_valid),
      .ds_aw_ready     (ds_aw_ready),
      .ds_aw_id        (ds_aw_id),
      .ds_aw_addr      (ds_aw_addr),
      .ds_aw_len       (ds_aw_len),
      .ds_w_valid      (ds_w_valid),
      .ds_w_ready      (ds_w_ready),
      .ds_w_data       (ds_w_data),
      .ds_w_strb       (ds_w_strb),
      .ds_w_last       (ds_w_last),
      .ds_b_valid      (ds_b_valid),
      .ds_b_ready      (ds_b_ready),
      .ds_b_id         (ds_b_id),
      .ds_b_resp       (ds_b_resp),
      .ds_done_valid   (ds_done_valid),
      .ds_done_ready   (ds_done_ready),
      .ds_done_ctx     (ds_done_ctx),
      .ds_done_status  (ds_done_status),
      .qm_abort_valid  (qm_abort_valid),
      .qm_abort_tag    (qm_abort_tag),
      .rs_valid        (rs_valid),
      .rs_ready        (rs_ready),
      .rs_tag          (rs_tag),
      .rs_data         (rs_data),
      .rs_done_valid   (rs_done_valid),
      .rs_done_status  (rs_done_status),
      .xr_member_vec   (xr_member_vec),
      .da_valid        (da_valid),
      .da_sec          (da_sec),
      .da_word         (da_word),
      .da_data         (da_data),
      .xo_valid        (xo_valid),
      .xo_ready        (xo_ready),
      .xo_tag          (xo_tag),
      .xo_cw           (xo_cw),
      .xo_ctx          (xo_ctx),
      .xo_rreq_valid   (xo_rreq_valid),
      .xo_rreq_ready   (xo_rreq_ready),
      .xo_rreq_ctx     (xo_rreq_ctx),
      .xo_rreq_word    (xo_rreq_word),
      .xo_rreq_len     (xo_rreq_len),
      .xo_rdat_valid   (xo_rdat_valid),
      .xo_rdat_ready   (xo_rdat_ready),
      .xo_rdat_data    (xo_rdat_data),
      .xo_rdat_last    (xo_rdat_last),
      .xo_done_valid   (xo_done_valid),
      .xo_done_ready   (xo_done_ready),
      .xo_done_ctx     (xo_done_ctx),
      .xo_done_status  (xo_done_status)
  );

  // ============================================================================================
  // Cross-die XOR parity engine (stripe contexts fed by the DMA's host-to-slot half)
  // ============================================================================================
  bnf_xor #(
      .XOR_CTX(XOR_CTX),
      .AXI_DW (AXI_DW),
      .Z_MAX  (Z_MAX),
      .BC_MAX (BC_MAX)
  ) u_xor (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .dh_xa_valid      (dh_xa_valid),
      .dh_xa_ctx        (dh_xa_ctx),
      .dh_xa_sec        (dh_xa_sec),
      .dh_xa_word       (dh_xa_word),
      .dh_xa_data       (dh_xa_data),
      .dh_xr_req_valid  (dh_xr_req_valid),
      .dh_xr_req_ready  (dh_xr_req_ready),
      .dh_xr_req_ctx    (dh_xr_req_ctx),
      .dh_xr_req_sec    (dh_xr_req_sec),
      .xs_xr_valid      (xs_xr_valid),
      .xs_xr_ready      (xs_xr_ready),
      .xs_xr_data       (xs_xr_data),
      .xs_xr_last       (xs_xr_last),
      .dh_xe_staged     (dh_xe_staged),
      .dh_xe_staged_ctx (dh_xe_staged_ctx),
      .dh_xe_mfail      (dh_xe_mfail),
      .dh_xe_mfail_ctx  (dh_xe_mfail_ctx),
      .dh_xe_clear      (dh_xe_clear),
      .dh_xe_clear_ctx  (dh_xe_clear_ctx),
      .dh_xe_sinc       (dh_xe_sinc),
      .dh_xrec_live     (dh_xrec_live),
      .dh_xrec_mode     (dh_xrec_mode),
      .dh_xrec_ctx      (dh_xrec_ctx),
      .xs_count         (xs_count),
      .xs_broken        (xs_broken),
      .rg_perf_clear    (rg_perf_clear),
      .sts_xor_ctx_state(sts_xor_ctx_state),
      .sts_xor_err_cnt  (sts_xor_err_cnt)
  );

  // ============================================================================================
  // XOR rebuild engine (rebuild reads: list fetch on the DMA's read port, member reads through
  // the queue manager, the rebuild context, rebuilt sectors through the DMA's slot-to-host half)
  // ============================================================================================
  bnf_xor_rb #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .AXI_DW     (AXI_DW),
      .AXI_AW     (AXI_AW),
      .NUM_CODES  (NUM_CODES),
      .RB_PAR     (RB_PAR),
      .Z_MAX      (Z_MAX),
      .BC_MAX     (BC_MAX),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_xor_rb (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .rg_code_loaded (rg_code_loaded),
      .rg_perf_clear  (rg_perf_clear),
      .sts_xor_rb_busy(sts_xor_rb_busy),
      .sts_xor_reb_cnt(sts_xor_reb_cnt),
      .rj_valid       (rj_valid),
      .rj_full        (rj_full),
      .rj_tag         (rj_tag),
      .rj_ring        (rj_ring),
      .rj_cws         (rj_cws),
      .rj_cwc         (rj_cwc),
      .rj_len         (rj_len),
      .rj_list        (rj_list),
      .rj_nopair      (rj_nopair),
      .rj_nocache     (rj_nocache),
      .mr_valid       (mr_valid),
      .mr_take        (mr_take),
      .mr_tag         (mr_tag),
      .mr_ring        (mr_ring),
      .mr_die         (mr_die),
      .mr_row         (mr_row),
      .mr_cws         (mr_cws),
      .mr_cwc         (mr_cwc),
      .mr_code        (mr_code),
      .mr_nopair      (mr_nopair),
      .mr_nocache     (mr_nocache),
      .xr_member_vec  (xr_member_vec),
      .xr_rb_vec      (xr_rb_vec),
      .xr_midx        (xr_midx),
      .ab_aborted     (qm_ab_aborted),
      .pc_open        (qm_pc_open),
      .xa_valid       (xa_valid),
      .xa_ready       (xa_ready),
      .xa_tag         (xa_tag),
      .mc_valid       (mc_valid),
      .mc_tag         (mc_tag),
      .mc_status      (mc_status),
      .mc_word1       (mc_word1),
      .rc_taken       (rc_taken),
      .rc_status      (rc_status),
      .xd_valid       (xd_valid),
      .xd_ready       (xd_ready),
      .xd_tag         (xd_tag),
      .xd_status      (xd_status),
      .xc_valid       (xc_valid),
      .xc_ready       (xc_ready),
      .xc_tag         (xc_tag),
      .xc_cw          (xc_cw),
      .xc_status      (xc_status),
      .xc_tier        (xc_tier),
      .xc_iter        (xc_iter),
      .xc_flips       (xc_flips),
      .xc_retry       (xc_retry),
      .xc_crc         (xc_crc),
      .dh_ar_valid    (dh_ar_valid),
      .dh_ar_ready    (dh_ar_ready),
      .dh_ar_id       (dh_ar_id),
      .dh_ar_addr     (dh_ar_addr),
      .dh_ar_len      (dh_ar_len),
      .dh_r_valid     (dh_r_valid),
      .dh_r_ready     (dh_r_ready),
      .dh_r_id        (dh_r_id),
      .dh_r_data      (dh_r_data),
      .dh_r_resp      (dh_r_resp),
      .dh_r_last      (dh_r_last),
      .m_ar_valid     (xm_ar_valid),
      .m_ar_ready     (xm_ar_ready),
      .m_ar_id        (xm_ar_id),
      .m_ar_addr      (xm_ar_addr),
      .m_ar_len       (xm_ar_len),
      .m_r_valid      (xm_r_valid),
      .m_r_ready      (xm_r_ready),
      .m_r_id         (xm_r_id),
      .m_r_data       (xm_r_data),
      .m_r_resp       (xm_r_resp),
      .m_r_last       (xm_r_last),
      .da_valid       (da_valid),
      .da_sec         (da_sec),
      .da_word        (da_word),
      .da_data        (da_data),
      .xo_valid       (xo_valid),
      .xo_ready       (xo_ready),
      .xo_tag         (xo_tag),
      .xo_cw          (xo_cw),
      .xo_ctx         (xo_ctx),
      .xo_rreq_valid  (xo_rreq_valid),
      .xo_rreq_ready  (xo_rreq_ready),
      .xo_rreq_ctx    (xo_rreq_ctx),
      .xo_rreq_word   (xo_rreq_word),
      .xo_rreq_len    (xo_rreq_len),
      .xo_rdat_valid  (xo_rdat_valid),
      .xo_rdat_ready  (xo_rdat_ready),
      .xo_rdat_data   (xo_rdat_data),
      .xo_rdat_last   (xo_rdat_last),
      .xo_done_valid  (xo_done_valid),
      .xo_done_ready  (xo_done_ready),
      .xo_done_ctx    (xo_done_ctx),
      .xo_done_status (xo_done_status)
  );

  // ============================================================================================
  // Recovery controller
  // ============================================================================================
  bnf_rcv #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .NUM_BF     (NUM_BF),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_rcv (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .ph_cw_valid      (ph_cw_valid & ~ph_cw_sweep),
      .ph_cw_ready      (rc_ph_cw_ready),
      .ph_cw_tag        (ph_cw_tag),
      .ph_cw_slot       (ph_cw_slot),
      .ph_cw_cw         (ph_cw_cw),
      .ph_cw_code       (ph_cw_code),
      .ph_cw_rctx       (ph_cw_rctx),
      .ph_cw_rctx_vld   (ph_cw_rctx_vld),
      .ph_cw_row        (ph_cw_row),
      .ph_cw_ce         (ph_cw_ce),
      .bf_job_valid     (bf_job_valid),
      .bf_job_ready     (bf_job_ready),
      .bf_job_slot      (bf_job_slot),
      .bf_job_code      (bf_job_code),
      .bf_job_ctx       (bf_job_ctx),
      .bf_res_valid     (bf_res_valid),
      .bf_res_ready     (bf_res_ready),
      .bf_res_ctx       (bf_res_ctx),
      .bf_res_ok        (bf_res_ok),
      .bf_res_abort     (bf_res_abort),
      .rc_cx_aborted    (rc_cx_aborted),
      .bf_res_iter      (bf_res_iter),
      .bf_res_flips     (bf_res_flips),
      .bf_res_bch       (bf_res_bch),
      .sc_job_valid     (sc_job_valid),
      .sc_job_ready     (sc_job_ready),
      .sc_job_soft      (sc_job_soft),
      .sc_job_slot0     (sc_job_slot0),
      .sc_job_slot1     (sc_job_slot1),
      .sc_job_slot2     (sc_job_slot2),
      .sc_job_code      (sc_job_code),
      .ms_job_valid     (ms_job_valid),
      .ms_job_ready     (ms_job_ready),
      .ms_job_soft      (ms_job_soft),
      .ms_job_wb_slot   (ms_job_wb_slot),
      .ms_job_code      (ms_job_code),
      .ms_job_ctx       (ms_job_ctx),
      .ms_res_valid     (ms_res_valid),
      .ms_res_ready     (ms_res_ready),
      .ms_res_ctx       (ms_res_ctx),
      .ms_res_ok        (ms_res_ok),
      .ms_res_abort     (ms_res_abort),
      .ms_res_iter      (ms_res_iter),
      .ms_res_bch       (ms_res_bch),
      .bc_res_valid     (bc_res_valid),
      .bc_res_ready     (bc_res_ready),
      .bc_res_ctx       (bc_res_ctx),
      .bc_res_ok        (bc_res_ok),
      .bc_res_ms        (bc_res_ms),
      .rc_rd_valid      (rc_rd_valid),
      .rc_rd_ready      (rc_rd_ready),
      .rc_rd_tag        (rc_rd_tag),
      .rc_rd_ctx        (rc_rd_ctx),
      .rc_rd_die        (rc_rd_die),
      .rc_rd_row        (rc_rd_row),
      .rc_rd_cw         (rc_rd_cw),
      .rc_rd_code       (rc_rd_code),
      .rc_rd_oset       (rc_rd_oset),
      .rc_rd_soft       (rc_rd_soft),
      .sd_rd_drop_valid (sd_rd_drop_valid),
      .sd_rd_drop_ready (sd_rd_drop_ready),
      .sd_rd_drop_ctx   (sd_rd_drop_ctx),
      .sd_rd_drop_status(sd_rd_drop_status),
      .rc_s2h_valid     (rc_s2h_valid),
      .rc_s2h_ready     (rc_s2h_ready),
      .rc_s2h_tag       (rc_s2h_tag),
      .rc_s2h_ctx       (rc_s2h_ctx),
      .rc_s2h_slot      (rc_s2h_slot),
      .rc_s2h_cw        (rc_s2h_cw),
      .ds_done_valid    (ds_done_valid),
      .ds_done_ready    (ds_done_ready),
      .ds_done_ctx      (ds_done_ctx),
      .ds_done_status   (ds_done_status),
      .rc_cw_valid      (rc_cw_valid),
      .rc_cw_ready      (rc_cw_ready),
      .rc_cw_tag        (rc_cw_tag),
      .rc_cw_cw         (rc_cw_cw),
      .rc_cw_status     (rc_cw_status),
      .rc_cw_tier       (rc_cw_tier),
      .rc_cw_iter       (rc_cw_iter),
      .rc_cw_flips      (rc_cw_flips),
      .rc_cw_retry      (rc_cw_retry),
      .rc_cw_crc_err    (rc_cw_crc_err),
      .rc_cw_bch        (rc_cw_bch),
      .rc_free_valid    (rc_free_valid),
      .rc_free_ready    (rc_free_ready),
      .rc_free_slot     (rc_free_slot),
      .qm_abort_valid   (qm_abort_valid),
      .qm_abort_tag     (qm_abort_tag),
      .cfg_retry_steps  (cfg_retry_steps),
      .rc_ev_tier       (rc_ev_tier),
      .rc_ev_uncorr     (rc_ev_uncorr),
      .rc_rlt_upd_valid (rc_rlt_upd_valid),
      .rc_rlt_upd_die   (rc_rlt_upd_die),
      .rc_rlt_upd_grp   (rc_rlt_upd_grp),
      .rc_rlt_upd_step  (rc_rlt_upd_step)
  );

  // ============================================================================================
  // LDPC codec: encoder, bit-flip decoders, soft-read combiner, min-sum decoder
  // ============================================================================================
  bnf_ldpc_enc #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BR_MAX   (BR_MAX),
      .NUM_CODES(NUM_CODES),
      .AXI_DW   (AXI_DW),
      .CPC      (CPC),
      .BUF_SLOTS(BUF_SLOTS),
      .NUM_TAGS (NUM_TAGS)
  ) u_enc (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .ctab_wr_valid (ctab_wr_valid),
      .ctab_wr_code  (ctab_wr_code),
      .ctab_wr_addr  (ctab_wr_addr),
      .ctab_wr_data  (ctab_wr_data),
      .ctab_hold     (ctab_hold),
      .enc_code_busy (enc_code_busy),
      .enc_job_valid (enc_job_valid),
      .enc_job_ready (enc_job_ready),
      .enc_job_slot  (enc_job_slot),
      .enc_job_code  (enc_job_code),
      .enc_job_tag   (enc_job_tag),
      .enc_done_valid(enc_done_valid),
      .enc_done_ready(enc_done_ready),
      .enc_done_slot (enc_done_slot),
      .enc_done_tag  (enc_done_tag),
      .enc_rreq_valid(enc_rreq_valid),
      .enc_rreq_ready(enc_rreq_ready),
      .enc_rreq_slot (enc_rreq_slot),
      .enc_rreq_word (enc_rreq_word),
      .enc_rreq_len  (enc_rreq_len),
      .enc_rdat_valid(enc_rdat_valid),
      .enc_rdat_ready(enc_rdat_ready),
      .enc_rdat_data (enc_rdat_data),
      .enc_rdat_last (enc_rdat_last),
      .enc_wr_valid  (enc_wr_valid),
      .enc_wr_ready  (enc_wr_ready),
      .enc_wr_slot   (enc_wr_slot),
      .enc_wr_word   (enc_wr_word),
      .enc_wr_data   (enc_wr_data)
  );

  genvar b;
  generate
    for (b = 0; b < NUM_BF; b = b + 1) begin : g_bf
      bnf_ldpc_bf #(
          .Z_MAX         (Z_MAX),
          .BC_MAX        (BC_MAX),
          .BR_MAX        (BR_MAX),
          .NUM_CODES     (NUM_CODES),
          .AXI_DW        (AXI_DW),
          .BF_COL_PER_CYC(BF_COL_PER_CYC),
          .BUF_SLOTS     (BUF_SLOTS)
      ) u_bf (
          .clk            (clk),
          .rst_n          (rst_n_sync),
          .ctab_wr_valid  (ctab_wr_valid),
          .ctab_wr_code   (ctab_wr_code),
          .ctab_wr_addr   (ctab_wr_addr),
          .ctab_wr_data   (ctab_wr_data),
          .ctab_hold      (ctab_hold),
          .bf_code_busy   (bf_code_busy[b*NUM_CODES+:NUM_CODES]),
          .cfg_bf_max_iter(cfg_bf_max_iter),
          .cfg_bf_thr_w   (cfg_bf_thr_w),
          .cfg_bf_thr_t   (cfg_bf_thr_t),
          .bf_job_valid   (bf_job_valid[b]),
          .bf_job_ready   (bf_job_ready[b]),
          .bf_job_slot    (bf_job_slot[b*SLOT_W+:SLOT_W]),
          .bf_job_code    (bf_job_code[b*2+:2]),
          .bf_job_ctx     (bf_job_ctx[b*CTX_W+:CTX_W]),
          .bf_abort_map   (rc_cx_aborted),
          .bf_res_valid   (bfd_res_valid[b]),
          .bf_res_ready   (bfd_res_ready[b]),
          .bf_res_ctx     (bfd_res_ctx[b*CTX_W+:CTX_W]),
          .bf_res_ok      (bfd_res_ok[b]),
          .bf_res_abort   (bfd_res_abort[b]),
          .bf_res_iter    (bfd_res_iter[b*6+:6]),
          .bf_res_flips   (bfd_res_flips[b*16+:16]),
          .bf_rreq_valid  (bf_rreq_valid[b]),
          .bf_rreq_ready  (bf_rreq_ready[b]),
          .bf_rreq_slot   (bf_rreq_slot[b*SLOT_W+:SLOT_W]),
          .bf_rreq_word   (bf_rreq_word[b*WORD_W+:WORD_W]),
          .bf_rreq_len    (bf_rreq_len[b*WORD_W+:WORD_W]),
          .bf_rdat_valid  (bf_rdat_valid[b]),
          .bf_rdat_ready  (bf_rdat_ready[b]),
          .bf_rdat_data   (bf_rdat_data[b*AXI_DW+:AXI_DW]),
          .bf_rdat_last   (bf_rdat_last[b]),
          .bf_wr_valid    (bf_wr_valid[b]),
          .bf_wr_ready    (bf_wr_ready[b]),
          .bf_wr_slot     (bf_wr_slot[b*SLOT_W+:SLOT_W]),
          .bf_wr_word     (bf_wr_word[b*WORD_W+:WORD_W]),
          .bf_wr_data     (bf_wr_data[b*AXI_DW+:AXI_DW])
      );
    end
  endgenerate

  bnf_ldpc_soft #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .NUM_CODES(NUM_CODES),
      .AXI_DW   (AXI_DW),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_soft (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .ctab_wr_valid (ctab_wr_valid),
      .ctab_wr_code  (ctab_wr_code),
      .ctab_wr_addr  (ctab_wr_addr),
      .ctab_wr_data  (ctab_wr_data),
      .ctab_hold     (ctab_hold),
      .sc_code_busy  (sc_code_busy),
      .sc_job_valid  (sc_job_valid),
      .sc_job_ready  (sc_job_ready),
      .sc_job_soft   (sc_job_soft),
      .sc_job_slot0  (sc_job_slot0),
      .sc_job_slot1  (sc_job_slot1),
      .sc_job_slot2  (sc_job_slot2),
      .sc_job_code   (sc_job_code),
      .sc_pair_valid (sc_pair_valid),
      .sc_pair_n_b   (sc_pair_n_b),
      .ms_pair_take  (ms_pair_take),
      .sc0_rreq_valid(sc0_rreq_valid),
      .sc0_rreq_ready(sc0_rreq_ready),
      .sc0_rreq_slot (sc0_rreq_slot),
      .sc0_rreq_word (sc0_rreq_word),
      .sc0_rreq_len  (sc0_rreq_len),
      .sc0_rdat_valid(sc0_rdat_valid),
      .sc0_rdat_ready(sc0_rdat_ready),
      .sc0_rdat_data (sc0_rdat_data),
      .sc0_rdat_last (sc0_rdat_last),
      .sc1_rreq_valid(sc1_rreq_valid),
      .sc1_rreq_ready(sc1_rreq_ready),
      .sc1_rreq_slot (sc1_rreq_slot),
      .sc1_rreq_word (sc1_rreq_word),
      .sc1_rreq_len  (sc1_rreq_len),
      .sc1_rdat_valid(sc1_rdat_valid),
      .sc1_rdat_ready(sc1_rdat_ready),
      .sc1_rdat_data (sc1_rdat_data),
      .sc1_rdat_last (sc1_rdat_last),
      .sc2_rreq_valid(sc2_rreq_valid),
      .sc2_rreq_ready(sc2_rreq_ready),
      .sc2_rreq_slot (sc2_rreq_slot),
      .sc2_rreq_word (sc2_rreq_word),
      .sc2_rreq_len  (sc2_rreq_len),
      .sc2_rdat_valid(sc2_rdat_valid),
      .sc2_rdat_ready(sc2_rdat_ready),
      .sc2_rdat_data (sc2_rdat_data),
      .sc2_rdat_last (sc2_rdat_last),
      .sc_llr_valid  (sc_llr_valid),
      .sc_llr_ready  (sc_llr_ready),
      .sc_llr_data   (sc_llr_data),
      .sc_llr_last   (sc_llr_last),
      .cfg_soft_llr  (cfg_soft_llr)
  );

  bnf_ldpc_ms #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BR_MAX   (BR_MAX),
      .NUM_CODES(NUM_CODES),
      .AXI_DW   (AXI_DW),
      .CPC      (CPC),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_ms (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .ctab_wr_valid   (ctab_wr_valid),
      .ctab_wr_code    (ctab_wr_code),
      .ctab_wr_addr    (ctab_wr_addr),
      .ctab_wr_data    (ctab_wr_data),
      .ctab_hold       (ctab_hold),
      .ms_code_busy    (ms_code_busy),
      .ms_code_reject  (ms_code_reject),
      .ms_job_valid    (ms_job_valid),
      .ms_job_ready    (ms_job_ready),
      .ms_job_soft     (ms_job_soft),
      .ms_job_wb_slot  (ms_job_wb_slot),
      .ms_job_code     (ms_job_code),
      .ms_job_ctx      (ms_job_ctx),
      .sc_pair_valid   (sc_pair_valid),
      .sc_pair_n_b     (sc_pair_n_b),
      .ms_pair_take    (ms_pair_take),
      .ms_abort_map    (rc_cx_aborted),
      .sc_llr_valid    (sc_llr_valid),
      .sc_llr_ready    (sc_llr_ready),
      .sc_llr_data     (sc_llr_data),
      .sc_llr_last     (sc_llr_last),
      .ms_res_valid    (msd_res_valid),
      .ms_res_ready    (msd_res_ready),
      .ms_res_ctx      (msd_res_ctx),
      .ms_res_ok       (msd_res_ok),
      .ms_res_abort    (msd_res_abort),
      .ms_res_lim      (msd_res_lim),
      .ms_res_iter     (msd_res_iter),
      .ms_wr_valid     (ms_wr_valid),
      .ms_wr_ready     (ms_wr_ready),
      .ms_wr_slot      (ms_wr_slot),
      .ms_wr_word      (ms_wr_word),
      .ms_wr_data      (ms_wr_data),
      .cfg_ms_max_iter (cfg_ms_max_iter),
      .cfg_ms_offset   (cfg_ms_offset),
      .cfg_ms_hard_mag (cfg_ms_hard_mag),
      .cfg_ms_soft_mag (cfg_ms_soft_mag),
      .perf_clear      (rg_perf_clear),
      .ms_edges_used   (ms_edges_used),
      .ms_edges_offered(ms_edges_offered)
  );

  // ============================================================================================
  // Outer BCH read path: result stages of the decoders and the correction engine
  // ============================================================================================
  bnf_bch_rd #(
      .NUM_BF   (NUM_BF),
      .NUM_CODES(NUM_CODES),
      .AXI_DW   (AXI_DW),
      .T_MAX    (BCH_T_MAX),
      .P        (BCH_P),
      .WORD_W   (WORD_W),
      .SLOT_W   (SLOT_W),
      .CTX_W    (CTX_W)
  ) u_bch_rd (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .cfg_en        (cfg_bch_en),
      .cfg_bch_t     (cfg_bch_t),
      .bf_job_fire   (bf_job_valid & bf_job_ready),
      .bf_job_slot   (bf_job_slot),
      .bf_job_code   (bf_job_code),
      .bf_job_ctx    (bf_job_ctx),
      .bf_rdat_fire  (bf_rdat_valid & bf_rdat_ready),
      .bf_rdat_data  (bf_rdat_data),
      .bf_wr_fire    (bf_wr_valid & bf_wr_ready),
      .bf_wr_slot    (bf_wr_slot),
      .bf_wr_word    (bf_wr_word),
      .bf_wr_data    (bf_wr_data),
      .bfd_res_valid (bfd_res_valid),
      .bfd_res_ready (bfd_res_ready),
      .bfd_res_ctx   (bfd_res_ctx),
      .bfd_res_ok    (bfd_res_ok),
      .bfd_res_abort (bfd_res_abort),
      .bfd_res_iter  (bfd_res_iter),
      .bfd_res_flips (bfd_res_flips),
      .bf_res_valid  (bf_res_valid),
      .bf_res_ready  (bf_res_ready),
      .bf_res_ctx    (bf_res_ctx),
      .bf_res_ok     (bf_res_ok),
      .bf_res_abort  (bf_res_abort),
      .bf_res_iter   (bf_res_iter),
      .bf_res_flips  (bf_res_flips),
      .bf_res_bch    (bf_res_bch),
      .ms_job_fire   (ms_job_valid && ms_job_ready),
      .ms_job_wb_slot(ms_job_wb_slot),
      .ms_job_code   (ms_job_code),
      .ms_job_ctx    (ms_job_ctx),
      .ms_wr_fire    (ms_wr_valid && ms_wr_ready),
      .ms_wr_slot    (ms_wr_slot),
      .ms_wr_word    (ms_wr_word),
      .ms_wr_data    (ms_wr_data),
      .msd_res_valid (msd_res_valid),
      .msd_res_ready (msd_res_ready),
      .msd_res_ctx   (msd_res_ctx),
      .msd_res_ok    (msd_res_ok),
      .msd_res_abort (msd_res_abort),
      .msd_res_lim   (msd_res_lim),
      .msd_res_iter  (msd_res_iter),
      .ms_res_valid  (ms_res_valid),
      .ms_res_ready  (ms_res_ready),
      .ms_res_ctx    (ms_res_ctx),
      .ms_res_ok     (ms_res_ok),
      .ms_res_abort  (ms_res_abort),
      .ms_res_iter   (ms_res_iter),
      .ms_res_bch    (ms_res_bch),
      .bc_rreq_valid (bc_rreq_valid),
      .bc_rreq_ready (bc_rreq_ready),
      .bc_rreq_slot  (bc_rreq_slot),
      .bc_rreq_word  (bc_rreq_word),
      .bc_rreq_len   (bc_rreq_len),
      .bc_rdat_valid (bc_rdat_valid),
      .bc_rdat_ready (bc_rdat_ready),
      .bc_rdat_data  (bc_rdat_data),
      .bc_rdat_last  (bc_rdat_last),
      .bc_wr_valid   (bc_wr_valid),
      .bc_wr_ready   (bc_wr_ready),
      .bc_wr_slot    (bc_wr_slot),
      .bc_wr_word    (bc_wr_word),
      .bc_wr_data    (bc_wr_data),
      .bc_res_valid  (bc_res_valid),
      .bc_res_ready  (bc_res_ready),
      .bc_res_ctx    (bc_res_ctx),
      .bc_res_ok     (bc_res_ok),
      .bc_res_ms     (bc_res_ms),
      .ev_nz         (ev_bch_nz),
      .ev_corr       (ev_bch_corr),
      .ev_fail       (ev_bch_fail),
      .ev_nerr       (ev_bch_nerr),
      .sts_queue     (sts_bch_queue)
  );

  // ============================================================================================
  // Read-level sweep controller: a sweep read's codeword report (ph_cw_sweep) goes here with its
  // ones count instead of to the recovery controller, and is always taken.
  // ============================================================================================
  assign ph_cw_ready = rc_ph_cw_ready | ph_cw_sweep;

  bnf_rlt_sweep #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .CNT_W      (CNT_W)
  ) u_rlt_sweep (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .cfg_rlt_tie_hi(cfg_rlt_tie_hi),
      .cs_sw_start   (cs_sw_start),
      .cs_sw_go      (cs_sw_go),
      .cs_sw_ce      (cs_sw_ce),
      .cs_sw_grp     (cs_sw_grp),
      .cs_sw_n       (cs_sw_n),
      .cs_sw_apply   (cs_sw_apply),
      .cs_sw_tag     (cs_sw_tag),
      .cw_valid      (ph_cw_valid & ph_cw_sweep),
      .cw_ones       (ph_cw_ones),
      .sw_res_valid  (sw_res_valid),
      .sw_res_status (sw_res_status),
      .sw_res_w1     (sw_res_w1),
      .sw_wr_valid   (sw_wr_valid),
      .sw_wr_ce      (sw_wr_ce),
      .sw_wr_grp     (sw_wr_grp),
      .sw_wr_idx     (sw_wr_idx),
      .rs_valid      (rs_valid),
      .rs_ready      (rs_ready),
      .rs_tag        (rs_tag),
      .rs_data       (rs_data),
      .rs_done_valid (rs_done_valid),
      .rs_done_status(rs_done_status)
  );

  // The queue manager compares the tail and head levels itself, so the doorbell pulses are not
  // needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, rg_sq_db, rg_cq_db};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
