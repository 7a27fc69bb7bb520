// bnf_regs: APB4 register file of Basalt-NFC (map in the Registers page).
//
// Function: the APB slave and the read multiplexer over the register blocks: global, ring,
//   interrupt, scheduler and flash-global registers (bnf_regs_glob), per-channel timing
//   (bnf_regs_chan), codec registers and the code-table window (bnf_regs_codec), the error log
//   (bnf_regs_log), interrupt coalescing and error status (bnf_regs_irq), performance counters
//   (bnf_regs_cnt), per-die counters and state (bnf_regs_die), the cross-die XOR parity
//   registers (bnf_regs_xor) and the outer BCH registers (bnf_regs_bch).
// Handshakes: APB4 slave. The setup phase decodes the address and registers the read data
//   and the error flag, so prdata and pslverr are flops in the access phase; the access phase
//   performs the write and the read side effects (LOG_DATA3 pops the error log, CYCLES_LO
//   snapshots CYCLES_HI). A CTAB_DATA write takes one wait state (pready low, from the flop
//   ap_ctw_q), in which the code-table window decides it from the units' busy flags; ctab_hold
//   keeps its code's jobs from being accepted until its broadcast has reached every copy.
//   pslverr answers a misaligned or unmapped address, a write to a read-only register, and a
//   CTAB_DATA write refused (code busy or out of range, or an outer BCH strength above
//   BCH_T_MAX); such a write changes nothing. pstrb selects the written bytes; pprot is ignored.
//   qm_log_ready is always 1: a record that finds the log full is dropped, ERR_STATUS[10] set.
// Latency: a cfg_* field changes the cycle after the access phase; doorbell, abort and
//   perf_clear pulses come the cycle after it, ctab_wr_* the cycle after the wait state.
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
    parameter integer BR_MAX      = 14,
    parameter integer NUM_CODES   = 4,
    parameter integer BUF_SLOTS   = 128,
    parameter integer BCH_T_MAX   = 8,
    parameter integer XOR_CTX     = 4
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
    output wire                                  rg_cq_db,
    input  wire [                          15:0] sts_cq_tail,
    input  wire                                  sts_cq_phase,
    input  wire [                          14:0] sts_cq_lost,
    output wire [                          15:0] cfg_abort_cid,
    output wire                                  rg_abort_valid,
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
    output wire [                          15:0] cfg_pair_hold,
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
    // codes whose jobs the units must not accept (a CTAB_DATA write of the code in flight)
    output wire [                 NUM_CODES-1:0] ctab_hold,
    input  wire [                 NUM_CODES-1:0] code_busy,
    input  wire [                 NUM_CODES-1:0] code_reject,
    output wire [                 NUM_CODES-1:0] rg_code_loaded,
    // outer BCH strength of each code (header word 2 [19:16]), code c in [4c+3:4c]
    output wire [               4*NUM_CODES-1:0] cfg_bch_t,
    // outer BCH: BCH_CTRL.en, the engine's queue, the counter events (one of each per cycle)
    output wire                                  cfg_bch_en,
    input  wire [                           2:0] sts_bch_queue,
    input  wire                                  ev_bch_nz,
    input  wire                                  ev_bch_corr,
    input  wire                                  ev_bch_fail,
    input  wire [                           3:0] ev_bch_nerr,
    // error log
    input  wire                                  qm_log_valid,
    output wire                                  qm_log_ready,
    // bits [127:96] (time stamp) are filled here from the cycle counter
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                         127:0] qm_log_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // counters
    output wire                                  rg_perf_clear,
    input  wire [                    NUM_CH-1:0] ph_perf_word,
    input  wire [                          31:0] ms_edges_used,
    input  wire [                          31:0] ms_edges_offered,
    input  wire [                           3:0] rc_ev_tier,
    input  wire                                  rc_ev_uncorr,
    input  wire                                  qm_cnt_valid,
    input  wire [$clog2(NUM_CH*DIES_PER_CH)-1:0] qm_cnt_die,
    input  wire [                           1:0] qm_cnt_kind,
    input  wire [                    NUM_CH-1:0] ph_pause,
    // suspend events from the die scheduler (DIE_SUSP)
    input  wire                                  sd_perf_susp_valid,
    input  wire [$clog2(NUM_CH*DIES_PER_CH)-1:0] sd_perf_susp_die,
    input  wire                                  sd_perf_susp_cross,
    // die state from the channel sequencers (DIE_STATE; die d in [d*16 +: 16])
    input  wire [     NUM_CH*DIES_PER_CH*16-1:0] cs_die_state,
    // read-level tracking (0x0E00 block): fields, table access pulses, the selected entry
    output wire [                           3:0] cfg_rlt_num,
    output wire                                  cfg_rlt_tie_hi,
    output wire                                  cfg_rlt_trk_en,
    output wire                                  cfg_rlt_retry_upd,
    output wire [                      8*32-1:0] cfg_rlt_set,
    output wire [                           7:0] cfg_rlt_sel_die,
    output wire [                           3:0] cfg_rlt_sel_grp,
    output wire                                  rg_rlt_clr,
    output wire                                  rg_rlt_trk_wr,
    output wire [                           3:0] rg_rlt_trk_wdata,
    input  wire [                           3:0] sts_rlt_trk,
    // cross-die XOR parity: enable, context state and counters (the Cross-die XOR parity page)
    output wire                                  cfg_xor_en,
    input  wire [                XOR_CTX*32-1:0] sts_xor_ctx_state,
    input  wire [                          31:0] sts_xor_err_cnt,
    input  wire [                          31:0] sts_xor_reb_cnt,
    input  wire                                  sts_xor_rb_busy
);

  // Register byte offsets the APB side needs (the Registers page; the blocks hold the others)
  localparam [15:0] A_IRQ_STATUS = 16'h0200;
  localparam [15:0] A_ERR_STATUS = 16'h0208;
  localparam [15:0] A_LOG_DATA3 = 16'h0810;
  localparam [15:0] A_CYCLES_LO = 16'h0904;
  localparam integer ERR_BITS = 12;
  localparam integer LOG_DEPTH = 16;

  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 1 && NUM_CH <= 8)
  `BNF_ELAB_CHECK(g_chk_dies, NUM_CH * DIES_PER_CH >= 2 && NUM_CH * DIES_PER_CH <= 64)
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 4 && BUF_SLOTS <= 1023)

  // ---------------------------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------------------------
  wire                ap_setup;
  wire                ap_access;
  reg                 ap_err_q;
  reg  [        31:0] ap_rdata_q;
  reg                 ap_wen_q;
  reg                 ap_ren_q;
  reg                 ap_refuse_q;
  reg                 ap_ctw_q;
  reg  [        15:0] ap_addr_q;
  wire [        15:0] ap_rd_addr;
  wire                ap_misalign;
  wire                ap_refuse;
  wire                ap_ct_wait;
  wire                ap_ctw_nxt;
  wire                ap_ct_decide;
  wire                ap_err_nxt;
  wire                ap_wr;
  wire                ap_rd;
  wire [        31:0] ap_wmask;
  wire                rd_hit;
  wire                rd_ro;
  wire [        31:0] rd_word;

  // Read words of the blocks: each drives zero when not addressed.
  wire                gl_hit;
  wire                gl_ro;
  wire [        31:0] gl_data;
  wire                lg_hit;
  wire [        31:0] lg_data;
  wire                cn_hit;
  wire [        31:0] cn_data;
  wire                dc_hit;
  wire [        31:0] dc_data;
  wire                ch_hit;
  wire [        31:0] ch_data;
  wire                cd_hit;
  wire                cd_ro;
  wire [        31:0] cd_data;
  wire                rl_hit;
  wire [        31:0] rl_data;
  wire                xo_hit;
  wire                xo_ro;
  wire [        31:0] xo_data;
  wire                bc_hit;
  wire                bc_ro;
  wire [        31:0] bc_data;

  // Block outputs used here
  wire [ERR_BITS-1:0] iq_err_status;
  wire                iq_irq_pending;
  wire [ERR_BITS-1:0] cfg_err_mask;
  wire [         7:0] cfg_coal_count;
  wire [        15:0] cfg_coal_timeout;
  wire [        31:0] cn_cycles_lo;
  wire                lg_overflow;
  wire                lg_pop;

  assign ap_setup = psel && !penable;
  assign ap_access = psel && penable;
  assign ap_misalign = (paddr[1:0] != 2'b00);
  assign ap_rd_addr = {paddr[15:2], 2'b00};

  // ---------------------------------------------------------------------------------------------
  // Setup phase: hit, read-only flag and word of the addressed register, error
  // ---------------------------------------------------------------------------------------------
  // The blocks decode disjoint offsets, so their hits and words are ORed.
  assign rd_hit = gl_hit || lg_hit || cn_hit || dc_hit || ch_hit || cd_hit || rl_hit || xo_hit
      || bc_hit;
  assign rd_ro = gl_ro || lg_hit || cn_hit || dc_hit || (cd_hit && cd_ro) || (xo_hit && xo_ro)
      || (bc_hit && bc_ro);
  assign rd_word = gl_data | lg_data | cn_data | dc_data | ch_data | cd_data | rl_data | xo_data
      | bc_data;

  // A CTAB_DATA write without another error takes one wait state (ap_ctw_q); a refused one
  // answers PSLVERR after it like the other errors.
  assign ap_err_nxt = ap_misalign || !rd_hit || (pwrite && rd_ro);
  assign ap_ctw_nxt = ap_setup && ap_ct_wait && !ap_err_nxt;
  assign ap_ct_decide = ap_ctw_q && ap_access;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_err_q    <= 1'b0;
      ap_wen_q    <= 1'b0;
      ap_ren_q    <= 1'b0;
      ap_refuse_q <= 1'b0;
      ap_ctw_q    <= 1'b0;
    end else begin
      ap_err_q    <= (ap_setup && ap_err_nxt) || ap_refuse;
      ap_wen_q    <= ap_setup && pwrite && !ap_err_nxt && !ap_ct_wait;
      ap_ren_q    <= ap_setup && !pwrite && !ap_err_nxt;
      ap_refuse_q <= ap_refuse;
      ap_ctw_q    <= ap_ctw_nxt;
    end
  end

  // Read data and address of the transfer: datapath registers loaded in the setup phase.
  always @(posedge clk) begin
    if (ap_setup) begin
      ap_rdata_q <= (pwrite || ap_err_nxt) ? 32'd0 : rd_word;
      ap_addr_q  <= ap_rd_addr;
    end
  end

  assign prdata  = ap_rdata_q;
  assign pready  = !ap_ctw_q;
  assign pslverr = ap_err_q;

  // ---------------------------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------------------------
  assign ap_wr    = ap_wen_q && ap_access;
  assign ap_rd    = ap_ren_q && ap_access;
  assign ap_wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign lg_pop   = ap_rd && (ap_addr_q == A_LOG_DATA3);

  // ---------------------------------------------------------------------------------------------
  // Global, ring, interrupt, scheduler and flash-global registers
  // ---------------------------------------------------------------------------------------------
  bnf_regs_glob #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .AXI_DW     (AXI_DW),
      .NUM_BF     (NUM_BF),
      .CPC        (CPC),
      .Z_MAX      (Z_MAX),
      .BC_MAX     (BC_MAX),
      .NUM_CODES  (NUM_CODES),
      .BUF_SLOTS  (BUF_SLOTS),
      .ERR_BITS   (ERR_BITS)
  ) u_glob (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wr                  (ap_wr),
      .wr_addr             (ap_addr_q),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .rd_addr             (ap_rd_addr),
      .rd_hit              (gl_hit),
      .rd_ro               (gl_ro),
      .rd_data             (gl_data),
      .sts_pool_free       (sts_pool_free),
      .sts_sq_head         (sts_sq_head),
      .sts_cq_tail         (sts_cq_tail),
      .sts_cq_phase        (sts_cq_phase),
      .sts_cq_lost         (sts_cq_lost),
      .sts_abort_busy      (sts_abort_busy),
      .sts_abort_found     (sts_abort_found),
      .sts_irq_pending     (iq_irq_pending),
      .sts_err_status      (iq_err_status),
      .cfg_enable          (cfg_enable),
      .cfg_rand_en         (cfg_rand_en),
      .cfg_rand_seed       (cfg_rand_seed),
      .cfg_cw_per_page     (cfg_cw_per_page),
      .cfg_pool_read_min   (cfg_pool_read_min),
      .cfg_sq_base         (cfg_sq_base),
      .cfg_sq_size         (cfg_sq_size),
      .cfg_sq_tail         (cfg_sq_tail),
      .rg_sq_db            (rg_sq_db),
      .cfg_sq_weight       (cfg_sq_weight),
      .cfg_sq_tag_resv     (cfg_sq_tag_resv),
      .cfg_cq_base         (cfg_cq_base),
      .cfg_cq_size         (cfg_cq_size),
      .cfg_cq_head         (cfg_cq_head),
      .rg_cq_db            (rg_cq_db),
      .cfg_abort_cid       (cfg_abort_cid),
      .rg_abort_valid      (rg_abort_valid),
      .cfg_coal_count      (cfg_coal_count),
      .cfg_coal_timeout    (cfg_coal_timeout),
      .cfg_err_mask        (cfg_err_mask),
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
      .rg_perf_clear       (rg_perf_clear)
  );

  // ---------------------------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------------------------
  bnf_regs_log #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_log (
      .clk         (clk),
      .rst_n       (rst_n),
      .qm_log_valid(qm_log_valid),
      .qm_log_ready(qm_log_ready),
      .qm_log_data (qm_log_data),
      .cycles_lo   (cn_cycles_lo),
      .rd_addr     (ap_rd_addr),
      .rd_pop      (lg_pop),
      .rd_hit      (lg_hit),
      .rd_data     (lg_data),
      .lg_overflow (lg_overflow)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupts and error status
  // ---------------------------------------------------------------------------------------------
  wire [ERR_BITS-1:0] iq_err_set;
  wire [ERR_BITS-1:0] iq_err_clr;
  wire                iq_irq_clr;
  // Write-one-to-clear image of the whole word; only the status bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        31:0] iq_w1c;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write-one-to-clear registers: unstrobed bytes clear nothing.
  assign iq_w1c = pwdata & ap_wmask;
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
  assign iq_err_clr = (ap_wr && ap_addr_q == A_ERR_STATUS) ? iq_w1c[ERR_BITS-1:0] :
      {ERR_BITS{1'b0}};
  assign iq_irq_clr = ap_wr && (ap_addr_q == A_IRQ_STATUS) && iq_w1c[0];

  bnf_regs_irq #(
      .ERR_BITS(ERR_BITS)
  ) u_irq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ev_cmpl         (ev_cmpl),
      .cfg_coal_count  (cfg_coal_count),
      .cfg_coal_timeout(cfg_coal_timeout),
      .irq_clr         (iq_irq_clr),
      .irq_pending     (iq_irq_pending),
      .err_set         (iq_err_set),
      .err_clr         (iq_err_clr),
      .cfg_err_mask    (cfg_err_mask),
      .err_status      (iq_err_status),
      .irq_cmpl        (irq_cmpl),
      .irq_err         (irq_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Performance counters, per-die counters and state
  // ---------------------------------------------------------------------------------------------
  bnf_regs_cnt #(
      .NUM_CH(NUM_CH)
  ) u_cnt (
      .clk             (clk),
      .rst_n           (rst_n),
      .perf_clear      (rg_perf_clear),
      .ph_perf_word    (ph_perf_word),
      .ms_edges_used   (ms_edges_used),
      .ms_edges_offered(ms_edges_offered),
      .rc_ev_tier      (rc_ev_tier),
      .rc_ev_uncorr    (rc_ev_uncorr),
      .ph_pause        (ph_pause),
      .rd_addr         (ap_rd_addr),
      .rd_lo_strobe    (ap_rd && (ap_addr_q == A_CYCLES_LO)),
      .rd_hit          (cn_hit),
      .rd_data         (cn_data),
      .cycles_lo       (cn_cycles_lo)
  );

  bnf_regs_die #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH)
  ) u_die (
      .clk               (clk),
      .rst_n             (rst_n),
      .perf_clear        (rg_perf_clear),
      .qm_cnt_valid      (qm_cnt_valid),
      .qm_cnt_die        (qm_cnt_die),
      .qm_cnt_kind       (qm_cnt_kind),
      .sd_perf_susp_valid(sd_perf_susp_valid),
      .sd_perf_susp_die  (sd_perf_susp_die),
      .sd_perf_susp_cross(sd_perf_susp_cross),
      .cs_die_state      (cs_die_state),
      .rd_addr           (ap_rd_addr),
      .rd_hit            (dc_hit),
      .rd_data           (dc_data)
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
      .rd_addr          (ap_rd_addr),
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
      .NUM_CODES(NUM_CODES),
      .BCH_T_MAX(BCH_T_MAX),
      .AXI_DW   (AXI_DW),
      .CPC      (CPC),
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BR_MAX   (BR_MAX)
  ) u_codec (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr             (ap_wr),
      .wr_addr        (ap_addr_q),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .rd_addr        (ap_rd_addr),
      .rd_write       (pwrite),
      .ct_wait        (ap_ct_wait),
      .ct_setup       (ap_ctw_nxt),
      .ct_decide      (ap_ct_decide),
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
      .ctab_hold      (ctab_hold),
      .code_busy      (code_busy),
      .code_reject    (code_reject),
      .rg_code_loaded (rg_code_loaded),
      .cfg_bch_t      (cfg_bch_t),
      .sts_bch_queue  (sts_bch_queue)
  );

  // ---------------------------------------------------------------------------------------------
  // Outer BCH registers (BCH_STATUS is in the codec block)
  // ---------------------------------------------------------------------------------------------
  bnf_regs_bch u_bch (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr        (ap_wr),
      .wr_addr   (ap_addr_q),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .rd_addr   (ap_rd_addr),
      .rd_hit    (bc_hit),
      .rd_ro     (bc_ro),
      .rd_data   (bc_data),
      .ev_nz     (ev_bch_nz),
      .ev_corr   (ev_bch_corr),
      .ev_fail   (ev_bch_fail),
      .ev_nerr   (ev_bch_nerr),
      .perf_clear(rg_perf_clear),
      .cfg_bch_en(cfg_bch_en)
  );

  // ---------------------------------------------------------------------------------------------
  // Read-level tracking register block
  // ---------------------------------------------------------------------------------------------
  bnf_regs_rlt u_rlt (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr               (ap_wr),
      .wr_addr          (ap_addr_q),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .rd_addr          (ap_rd_addr),
      .rd_hit           (rl_hit),
      .rd_data          (rl_data),
      .cfg_rlt_num      (cfg_rlt_num),
      .cfg_rlt_tie_hi   (cfg_rlt_tie_hi),
      .cfg_rlt_trk_en   (cfg_rlt_trk_en),
      .cfg_rlt_retry_upd(cfg_rlt_retry_upd),
      .cfg_rlt_set      (cfg_rlt_set),
      .cfg_rlt_sel_die  (cfg_rlt_sel_die),
      .cfg_rlt_sel_grp  (cfg_rlt_sel_grp),
      .rg_rlt_clr       (rg_rlt_clr),
      .rg_rlt_trk_wr    (rg_rlt_trk_wr),
      .rg_rlt_trk_wdata (rg_rlt_trk_wdata),
      .sts_rlt_trk      (sts_rlt_trk)
  );

  // ---------------------------------------------------------------------------------------------
  // Cross-die XOR parity registers
  // ---------------------------------------------------------------------------------------------
  bnf_regs_xor #(
      .XOR_CTX(XOR_CTX)
  ) u_xor (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr               (ap_wr),
      .wr_addr          (ap_addr_q),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .rd_addr          (ap_rd_addr),
      .rd_hit           (xo_hit),
      .rd_ro            (xo_ro),
      .rd_data          (xo_data),
      .sts_xor_ctx_state(sts_xor_ctx_state),
      .sts_xor_err_cnt  (sts_xor_err_cnt),
      .sts_xor_reb_cnt  (sts_xor_reb_cnt),
      .sts_xor_rb_busy  (sts_xor_rb_busy),
      .cfg_xor_en       (cfg_xor_en)
  );

endmodule
