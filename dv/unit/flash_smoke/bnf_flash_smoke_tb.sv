// bnf_flash_smoke_tb: smoke test of the channel sequencer and the PHY adapter of one
// channel. bnf_chseq and bnf_phy_adapter are connected as in bnf_top; the test drives the
// sd_op port with directed die operations and the per-die read-waiting flags (sd_rd_wait), a
// behavioural NAND responder (bnf_fs_nand) answers on the PHY interface and a buffer model
// (bnf_fs_buf) serves the buffer agent port. Expected values come from the specification:
// status, ID and feature bytes from the responder's definition, page contents from the test's
// own CRC-32 and randomizer (bnf_fs_ref), command counts from the micro-program of the
// specification page "Channel sequencer", suspend outcomes and die states from that page's
// rules (bnf_fs_ref).
// Build with +define+BNF_FS_BOOT for the boot-2ch parameters (enterprise-8ch otherwise), and
// --timescale 1ps/1ps.
module bnf_flash_smoke_tb;

`ifdef BNF_FS_BOOT
  `include "bnf_cfg_boot.vh"
  localparam int Z_LOG2 = 5;
  localparam int N_B = 576;
  localparam int M_B = 56;
  localparam string CFG_NAME = "boot";
`else
  `include "bnf_cfg_enterprise.vh"
  localparam int Z_LOG2 = 7;
  localparam int N_B = 144;
  localparam int M_B = 14;
  localparam string CFG_NAME = "enterprise";
`endif
  `include "bnf_defs.vh"

  localparam int D = DIES_PER_CH;
  localparam int CE_W = (D > 1) ? $clog2(D) : 1;
  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int SLOT_W = $clog2(BUF_SLOTS);
  localparam int WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam int W = AXI_DW;
  localparam int CWB = N_B << (Z_LOG2 - 3);
  localparam int WATCHDOG = 3_000_000;
  localparam string TEST_NAME = {"flash_smoke_", CFG_NAME};

  // ---------------------------------------------------------------- clocks and resets
  logic clk = 1'b0;
  logic phy_clk = 1'b0;
  logic rst_n = 1'b0;
  logic phy_rst_n = 1'b0;
  // core 500 MHz, PHY 200 MHz (picoseconds: the build uses --timescale 1ps/1ps)
  always #1000 clk = !clk;
  initial begin
    #730;
    forever #2500 phy_clk = !phy_clk;
  end

  // ---------------------------------------------------------------- DUT connections
  logic                 sd_op_valid;
  logic                 sd_op_ready;
  logic [          3:0] sd_op_kind;
  logic [     CE_W-1:0] sd_op_ce;
  logic [    TAG_W-1:0] sd_op_tag;
  logic [         19:0] sd_op_row;
  logic [          2:0] sd_op_cw_start;
  logic [          3:0] sd_op_cw_cnt;
  logic [          1:0] sd_op_code;
  logic [          3:0] sd_op_oset;
  logic [          1:0] sd_op_nreads;
  logic [   SLOT_W-1:0] sd_op_rctx;
  logic                 sd_op_rctx_vld;
  logic [          7:0] sd_op_faddr;
  logic [         31:0] sd_op_fdata;
  logic [ 8*SLOT_W-1:0] sd_op_slots;
  logic [          1:0] sd_op_cache;
  logic                 sd_op_mp;
  logic [    TAG_W-1:0] sd_op_tag2;
  logic [         19:0] sd_op_row2;
  logic [          2:0] sd_op_cw_start2;
  logic [          3:0] sd_op_cw_cnt2;
  logic [ 8*SLOT_W-1:0] sd_op_slots2;
  logic [        D-1:0] cs_ctx_busy;
  logic [     16*D-1:0] cs_die_state;
  logic                 cs_done_valid;
  logic                 cs_done_ready;
  logic [     CE_W-1:0] cs_done_ce;
  logic [          3:0] cs_done_kind;
  logic [    TAG_W-1:0] cs_done_tag;
  logic [    TAG_W-1:0] cs_done_tag2;
  logic                 cs_done_mp;
  logic [          7:0] cs_done_status;
  logic [         31:0] cs_done_data;
  logic                 cs_done_offline;
  logic                 cs_done_susp_done;
  logic                 cs_uop_valid;
  logic                 cs_uop_ready;
  logic [          2:0] cs_uop_type;
  logic [     CE_W-1:0] cs_uop_ce;
  logic [         15:0] cs_uop_arg;
  logic                 cs_uop_sink;
  logic [   SLOT_W-1:0] cs_uop_slot;
  logic [    TAG_W-1:0] cs_uop_tag;
  logic [          2:0] cs_uop_cw;
  logic [         19:0] cs_uop_row;
  logic [          1:0] cs_uop_code;
  logic [   SLOT_W-1:0] cs_uop_rctx;
  logic                 cs_uop_rctx_vld;
  logic                 cs_uop_sweep;
  logic                 cs_free_valid;
  logic                 cs_free_ready;
  logic [   SLOT_W-1:0] cs_free_slot;
  logic                 ph_st_valid;
  logic [         15:0] ph_st_data;
  logic                 ph_sync_valid;
  logic [     CE_W-1:0] ph_sync_ce;
  logic                 ph_crc_valid;
  logic                 ph_crc_ok;
  logic [        D-1:0] ph_rb_n;
  logic                 ph_perf_word;
  logic                 ph_pause;
  logic                 ph_cw_valid;
  logic                 ph_cw_ready;
  logic [    TAG_W-1:0] ph_cw_tag;
  logic [   SLOT_W-1:0] ph_cw_slot;
  logic [          2:0] ph_cw_cw;
  logic [          1:0] ph_cw_code;
  logic [   SLOT_W-1:0] ph_cw_rctx;
  logic                 ph_cw_rctx_vld;
  logic [         19:0] ph_cw_row;
  logic [     CE_W-1:0] ph_cw_ce;
  logic [NUM_CODES-1:0] cs_code_busy;
  logic                 ctab_wr_valid;
  logic [          1:0] ctab_wr_code;
  logic [         12:0] ctab_wr_addr;
  logic [         31:0] ctab_wr_data;

  // configuration
  logic [          7:0] cfg_t_wb = 8'd4;
  logic [          7:0] cfg_t_whr = 8'd6;
  logic [          7:0] cfg_t_adl = 8'd8;
  logic [          7:0] cfg_t_ccs = 8'd8;
  logic [          7:0] cfg_t_rhw = 8'd5;
  logic [          7:0] cfg_t_rr = 8'd3;
  logic [         15:0] cfg_t_feat = 16'd20;
  logic [         15:0] cfg_t_rst = 16'd30;
  logic [         15:0] cfg_t_susp = 16'd20;
  logic                 cfg_poll_mode = 1'b0;
  logic [         15:0] cfg_poll_interval = 16'd40;
  logic [         15:0] cfg_to_read = 16'd3;
  logic [         15:0] cfg_to_prog = 16'd3;
  logic [         15:0] cfg_to_erase = 16'd3;
  logic [         15:0] cfg_to_other = 16'd3;
  logic [          3:0] cfg_retry_max = 4'd2;
  logic [          7:0] cfg_opc_suspend = 8'h84;
  logic [          7:0] cfg_opc_resume = 8'hD2;
  logic [          7:0] cfg_feat_read_offset = 8'h89;
  logic [          2:0] cfg_stat_susp_bit = 3'd2;
  logic [        255:0] cfg_retry_set;
  logic [         11:0] cfg_soft_set = {4'd3, 4'd2, 4'd1};
  logic                 cfg_rand_en = 1'b1;
  logic [         22:0] cfg_rand_seed = 23'h5A5A5A;
  // The scheduler's per-die read-waiting flags (Interfaces page, sd_rd_wait). All set unless a
  // case clears one: a suspend sent by the tests then finds its read still waiting, as the
  // scheduler's suspends do.
  logic [        D-1:0] sd_rd_wait = '1;

  bnf_fs_phy_if #(.D(D)) phy_if (.clk(phy_clk));
  bnf_fs_buf_if #(
      .SLOT_W(SLOT_W),
      .WORD_W(WORD_W),
      .W(W)
  ) buf_if (
      .clk(clk)
  );

  bnf_chseq #(
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .BUF_SLOTS  (BUF_SLOTS),
      .NUM_CODES  (NUM_CODES)
  ) u_chseq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sd_op_valid         (sd_op_valid),
      .sd_op_ready         (sd_op_ready),
      .sd_op_kind          (sd_op_kind),
      .sd_op_ce            (sd_op_ce),
      .sd_op_tag           (sd_op_tag),
      .sd_op_row           (sd_op_row),
      .sd_op_cw_start      (sd_op_cw_start),
      .sd_op_cw_cnt        (sd_op_cw_cnt),
      .sd_op_code          (sd_op_code),
      .sd_op_oset          (sd_op_oset),
      .sd_op_nreads        (sd_op_nreads),
      .sd_op_rctx          (sd_op_rctx),
      .sd_op_rctx_vld      (sd_op_rctx_vld),
      .sd_op_faddr         (sd_op_faddr),
      .sd_op_fdata         (sd_op_fdata),
      .sd_op_slots         (sd_op_slots),
      .sd_op_cache         (sd_op_cache),
      .sd_op_nrow          (20'd0),
      .sd_op_nrow_vld      (1'b0),
      .sd_op_mp            (sd_op_mp),
      .sd_op_tag2          (sd_op_tag2),
      .sd_op_row2          (sd_op_row2),
      .sd_op_cw_start2     (sd_op_cw_start2),
      .sd_op_cw_cnt2       (sd_op_cw_cnt2),
      .sd_op_slots2        (sd_op_slots2),
      .cs_ctx_busy         (cs_ctx_busy),
      // no scheduler here: no re-read ever waits, so no first read gives its die back
      .sd_rr_wait          ({D{1'b0}}),
      // the scheduler's read-waiting flags, driven by the suspend withdrawal cases
      .sd_rd_wait          (sd_rd_wait),
      .cs_die_state        (cs_die_state),
      .cs_done_valid       (cs_done_valid),
      .cs_done_ready       (cs_done_ready),
      .cs_done_ce          (cs_done_ce),
      .cs_done_kind        (cs_done_kind),
      .cs_done_tag         (cs_done_tag),
      .cs_done_tag2        (cs_done_tag2),
      .cs_done_mp          (cs_done_mp),
      .cs_done_status      (cs_done_status),
      .cs_done_data        (cs_done_data),
      .cs_done_offline     (cs_done_offline),
      .cs_done_susp_done   (cs_done_susp_done),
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
      .cs_alloc_valid      (buf_if.alloc_valid),
      .cs_alloc_ready      (buf_if.alloc_ready),
      .cs_alloc_pool       (buf_if.alloc_pool),
      .cs_alloc_n          (buf_if.alloc_n),
      .cs_agnt_valid       (buf_if.agnt_valid),
      .cs_rc_alloc_valid   (buf_if.rc_alloc_valid),
      .cs_rc_alloc_ready   (buf_if.rc_alloc_ready),
      .cs_rc_alloc_n       (buf_if.rc_alloc_n),
      .cs_rc_agnt_valid    (buf_if.rc_agnt_valid),
      .cs_agnt_slot        (buf_if.agnt_slot),
      .ctab_wr_valid       (ctab_wr_valid),
      .ctab_wr_code        (ctab_wr_code),
      .ctab_wr_addr        (ctab_wr_addr),
      .ctab_wr_data        (ctab_wr_data),
      .ctab_hold           ('0),
      .cs_code_busy        (cs_code_busy),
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
      // ports of units added beside this one, not used by this testbench
      .rl_upd_valid        ('0),
      .rl_upd_ce           ('0),
      .rl_upd_grp          ('0),
      .rl_upd_step         ('0),
      .rl_clr              ('0),
      .rl_wr_valid         ('0),
      .rl_sel_ce           ('0),
      .rl_sel_grp          ('0),
      .rl_wr_ent           ('0),
      .rl_sel_ent          (),
      .cfg_rlt_trk_en      ('0),
      .cfg_rlt_retry_upd   ('0),
      .cfg_rlt_num         ('0),
      .cfg_rlt_set         ('0),
      .rl_sw_wr_valid      (1'b0),
      .rl_sw_wr_ce         ('0),
      .rl_sw_wr_grp        ('0),
      .rl_sw_wr_idx        ('0),
      .qm_abort_valid      (1'b0),
      .qm_abort_tag        ('0),
      .cs_sw_start         (),
      .cs_sw_go            (),
      .cs_sw_ce            (),
      .cs_sw_grp           (),
      .cs_sw_n             (),
      .cs_sw_apply         (),
      .cs_sw_tag           (),
      .sw_res_valid        (1'b0),
      .sw_res_status       ('0),
      .sw_res_w1           ('0)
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
      .rst_n          (rst_n),
      .test_mode      (1'b0),
      .phy_clk        (phy_clk),
      .phy_rst_n      (phy_rst_n),
      .phy_cle        (phy_if.cle),
      .phy_ale        (phy_if.ale),
      .phy_wen        (phy_if.wen),
      .phy_ren        (phy_if.ren),
      .phy_dout       (phy_if.dout),
      .phy_din        (phy_if.din),
      .phy_din_valid  (phy_if.din_valid),
      .phy_ce_n       (phy_if.ce_n),
      .phy_rb_n       (phy_if.rb_n),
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
      .ph_perf_word   (ph_perf_word),
      .ph_pause       (ph_pause),
      .ph_rreq_valid  (buf_if.rreq_valid),
      .ph_rreq_ready  (buf_if.rreq_ready),
      .ph_rreq_slot   (buf_if.rreq_slot),
      .ph_rreq_word   (buf_if.rreq_word),
      .ph_rreq_len    (buf_if.rreq_len),
      .ph_rdat_valid  (buf_if.rdat_valid),
      .ph_rdat_ready  (buf_if.rdat_ready),
      .ph_rdat_data   (buf_if.rdat_data),
      .ph_rdat_last   (buf_if.rdat_last),
      .ph_wr_valid    (buf_if.wr_valid),
      .ph_wr_ready    (buf_if.wr_ready),
      .ph_wr_slot     (buf_if.wr_slot),
      .ph_wr_word     (buf_if.wr_word),
      .ph_wr_data     (buf_if.wr_data),
      .ph_free_valid  (buf_if.free_valid),
      .ph_free_ready  (buf_if.free_ready),
      .ph_free_slot   (buf_if.free_slot),
      .ph_cw_valid    (ph_cw_valid),
      .ph_cw_ready    (ph_cw_ready),
      .ph_cw_tag      (ph_cw_tag),
      .ph_cw_slot     (ph_cw_slot),
      .ph_cw_cw       (ph_cw_cw),
      .ph_cw_code     (ph_cw_code),
      .ph_cw_rctx     (ph_cw_rctx),
      .ph_cw_rctx_vld (ph_cw_rctx_vld),
      .ph_cw_row      (ph_cw_row),
      .ph_cw_ce       (ph_cw_ce),
      .cfg_rand_en    (cfg_rand_en),
      .cfg_rand_seed  (cfg_rand_seed),
      // ports of units added beside this one, not used by this testbench
      .ph_cw_ones     (),
      .ph_cw_sweep    ()
  );

  // ---------------------------------------------------------------- models
  bnf_fs_nand #(.D(D)) nand_m;
  bnf_fs_buf #(
      .SLOT_W(SLOT_W),
      .WORD_W(WORD_W),
      .W(W)
  ) buf_m;

  // ---------------------------------------------------------------- result collection
  typedef struct {
    int ce;
    int kind;
    int tag;
    int tag2;
    bit mp;
    int status;
    bit [31:0] data;
    bit offline;
    bit susp_done;
    longint t;  // core cycle of the handshake
  } done_t;
  typedef struct {
    int tag;
    int slot;
    int cw;
    int code;
    int rctx;
    bit rctx_vld;
    int row;
    int ce;
  } cw_t;

  bit     trace_ev = $test$plusargs("trace_events");
  done_t  done_q                                    [$];
  cw_t    cw_q                                      [$];
  string  fails                                     [$];
  longint cycle = 0;
  int     n_pause = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cs_done_ready <= ($urandom_range(99) < 70);
    ph_cw_ready <= ($urandom_range(99) < 70);
    if (rst_n && cs_done_valid && cs_done_ready) begin
      done_q.push_back('{int'(cs_done_ce), int'(cs_done_kind), int'(cs_done_tag),
                       int'(cs_done_tag2), cs_done_mp, int'(cs_done_status), cs_done_data,
                       cs_done_offline, cs_done_susp_done, cycle});
    end
    if (rst_n && ph_cw_valid && ph_cw_ready) begin
      cw_q.push_back('{int'(ph_cw_tag), int'(ph_cw_slot), int'(ph_cw_cw), int'(ph_cw_code),
                     int'(ph_cw_rctx), ph_cw_rctx_vld, int'(ph_cw_row), int'(ph_cw_ce)});
    end
    if (rst_n && ph_pause) n_pause <= n_pause + 1;
    if (rst_n && ph_perf_word) perf_words <= perf_words + 1;
    if (trace_ev && ph_sync_valid) $display("[%0d] sync die %0d", cycle, ph_sync_ce);
    if (trace_ev && cs_done_valid && cs_done_ready) begin
      $display("[%0d] done die %0d kind %0d", cycle, cs_done_ce, cs_done_kind);
    end
    if (trace_ev && sd_op_valid && sd_op_ready) begin
      $display("[%0d] op die %0d kind %0d", cycle, sd_op_ce, sd_op_kind);
    end
  end

  // PHY data-cycle measurement: data cycles (data-in or data-out request) between the first and
  // the last data cycle while measuring.
  bit     meas_on = 0;
  longint meas_first = -1;
  longint meas_last = 0;
  longint meas_data = 0;
  longint phy_cycle = 0;
  longint phy_words = 0;
  longint perf_words = 0;
  always @(posedge phy_clk) begin
    phy_cycle <= phy_cycle + 1;
    if (phy_rst_n && (phy_if.ren || phy_if.wen)) phy_words <= phy_words + 1;
    if (meas_on && (phy_if.ren || phy_if.wen)) begin
      if (meas_first < 0) meas_first <= phy_cycle;
      meas_last <= phy_cycle;
      meas_data <= meas_data + 1;
    end
  end

  function automatic void fail(string msg);
    fails.push_back(msg);
    $display("[%0d] FAIL: %s", cycle, msg);
  endfunction

  function automatic void expect_eq(string what, longint got, longint exp);
    if (got != exp) fail($sformatf("%s: got %0h, expected %0h", what, got, exp));
  endfunction

  // ---------------------------------------------------------------- stimulus tasks
  task automatic idle_op();
    sd_op_valid     <= 1'b0;
    sd_op_kind      <= OPK_READ;
    sd_op_ce        <= '0;
    sd_op_tag       <= '0;
    sd_op_row       <= '0;
    sd_op_cw_start  <= '0;
    sd_op_cw_cnt    <= '0;
    sd_op_code      <= '0;
    sd_op_oset      <= OSET_DEFAULT;
    sd_op_nreads    <= 2'd1;
    sd_op_rctx      <= '0;
    sd_op_rctx_vld  <= 1'b0;
    sd_op_faddr     <= '0;
    sd_op_fdata     <= '0;
    sd_op_slots     <= '0;
    sd_op_cache     <= CACHE_NONE;
    sd_op_mp        <= 1'b0;
    sd_op_tag2      <= '0;
    sd_op_row2      <= '0;
    sd_op_cw_start2 <= '0;
    sd_op_cw_cnt2   <= '0;
    sd_op_slots2    <= '0;
  endtask

  task automatic send_op(input int kind, input int ce, input int tag, input int row = 0,
                         input int cws = 0, input int cnt = 1, input int oset = OSET_DEFAULT,
                         input int nreads = 1, input int rctx = 0, input bit rctx_vld = 0,
                         input int faddr = 0, input bit [31:0] fdata = 0, input int slots[] = '{},
                         input bit mp = 0, input int tag2 = 0, input int row2 = 0,
                         input int cws2 = 0, input int cnt2 = 0, input int slots2[] = '{},
                         input int cache = CACHE_NONE);
    logic [8*SLOT_W-1:0] sl;
    logic [8*SLOT_W-1:0] sl2;
    sl  = '0;
    sl2 = '0;
    foreach (slots[i]) sl[i*SLOT_W+:SLOT_W] = SLOT_W'(slots[i]);
    foreach (slots2[i]) sl2[i*SLOT_W+:SLOT_W] = SLOT_W'(slots2[i]);
    @(posedge clk);
    sd_op_valid     <= 1'b1;
    sd_op_kind      <= 4'(kind);
    sd_op_ce        <= CE_W'(ce);
    sd_op_tag       <= TAG_W'(tag % NUM_TAGS);
    sd_op_row       <= 20'(row);
    sd_op_cw_start  <= 3'(cws);
    sd_op_cw_cnt    <= 4'(cnt);
    sd_op_oset      <= 4'(oset);
    sd_op_nreads    <= 2'(nreads);
    sd_op_rctx      <= SLOT_W'(rctx);
    sd_op_rctx_vld  <= rctx_vld;
    sd_op_faddr     <= 8'(faddr);
    sd_op_fdata     <= fdata;
    sd_op_slots     <= sl;
    sd_op_cache     <= 2'(cache);
    sd_op_mp        <= mp;
    sd_op_tag2      <= TAG_W'(tag2 % NUM_TAGS);
    sd_op_row2      <= 20'(row2);
    sd_op_cw_start2 <= 3'(cws2);
    sd_op_cw_cnt2   <= 4'(cnt2);
    sd_op_slots2    <= sl2;
    do @(posedge clk); while (!sd_op_ready);
    idle_op();
  endtask

  // Wait for the done of (kind, tag), up to max_cycles. Test tags count up and wrap at
  // NUM_TAGS; each is finished before it comes round again.
  task automatic wait_done(input int kind, input int tag, output done_t d,
                           input int max_cycles = 200000);
    int n;
    bit found;
    n = 0;
    found = 0;
    while (!found && n < max_cycles) begin
      foreach (done_q[i]) begin
        if (!found && done_q[i].kind == kind && done_q[i].tag == (tag % NUM_TAGS)) begin
          d = done_q[i];
          done_q.delete(i);
          found = 1;
        end
      end
      if (!found) begin
        @(posedge clk);
        n++;
      end
    end
    if (!found) begin
      fail($sformatf("no done for kind %0d tag %0d", kind, tag));
      d = '{default: 0};
      d.status = -1;
    end
  endtask

  task automatic wait_cw(input int tag, input int cw, output cw_t c, input int max_cycles = 200000);
    int n;
    bit found;
    n = 0;
    found = 0;
    while (!found && n < max_cycles) begin
      foreach (cw_q[i]) begin
        if (!found && cw_q[i].tag == (tag % NUM_TAGS) && cw_q[i].cw == cw) begin
          c = cw_q[i];
          cw_q.delete(i);
          found = 1;
        end
      end
      if (!found) begin
        @(posedge clk);
        n++;
      end
    end
    if (!found) begin
      fail($sformatf("no codeword report for tag %0d cw %0d", tag, cw));
      c = '{default: 0};
    end
  endtask

  // Stage one codeword in a fresh slot, as the DMA and encoder would.
  function automatic int stage_cw(ref bit [7:0] cw[]);
    int s;
    s = buf_m.take_slot();
    for (int b = 0; b < CWB; b++) buf_m.put_byte(s, b, cw[b]);
    return s;
  endfunction

  // The die's page must hold the codeword randomized with (row, cw index) at its column.
  function automatic void check_page(string what, int die, int row, int cwi, ref bit [7:0] cw[]);
    bit [7:0] mask[];
    longint k;
    int bad;
    k = nand_m.pkey(die, row);
    if (!nand_m.pages.exists(k)) begin
      fail($sformatf("%s: page die %0d row %05h not programmed", what, die, row));
      return;
    end
    bnf_fs_ref::prbs_mask(cfg_rand_seed, 20'(row), 3'(cwi), CWB, mask);
    bad = 0;
    for (int b = 0; b < CWB; b++) begin
      if (nand_m.pages[k][cwi*CWB+b] != (cw[b] ^ (cfg_rand_en ? mask[b] : 8'h00))) bad++;
    end
    if (bad != 0)
      fail($sformatf("%s: %0d page bytes differ (die %0d cw %0d)", what, bad, die, cwi));
  endfunction

  // The slot must hold the codeword as it was programmed; the slot is then released.
  function automatic void check_slot(string what, int slot, ref bit [7:0] cw[]);
    int bad;
    bad = 0;
    for (int b = 0; b < CWB; b++) if (buf_m.get_byte(slot, b) != cw[b]) bad++;
    if (bad != 0) fail($sformatf("%s: %0d slot bytes differ (slot %0d)", what, bad, slot));
    buf_m.release_slot(slot);
  endfunction

  // Release the slots of codeword reports the test does not inspect.
  function automatic void drain_cws();
    foreach (cw_q[i]) buf_m.release_slot(cw_q[i].slot);
    cw_q.delete();
  endfunction

  // Slots the sequencer released on its cs_free port (the PHY adapter's free register passes
  // each to the buffer a cycle or more later, behind the write path's frees).
  int cs_freed_log[$];
  always @(posedge clk) begin
    if (rst_n && cs_free_valid && cs_free_ready) cs_freed_log.push_back(int'(cs_free_slot));
  end

  function automatic bit cs_released(int slot);
    foreach (cs_freed_log[i]) if (cs_freed_log[i] == slot) return 1;
    return 0;
  endfunction

  function automatic bit freed(int slot);
    foreach (buf_m.freed_log[i]) if (buf_m.freed_log[i] == slot) return 1;
    return 0;
  endfunction

  task automatic ctab_header(input int code, input int z_log2, input int m_b, input int n_b);
    @(posedge clk);
    ctab_wr_valid <= 1'b1;
    ctab_wr_code  <= 2'(code);
    ctab_wr_addr  <= 13'd0;
    ctab_wr_data  <= {6'h00, 10'(n_b), 8'(m_b), 4'h0, 4'(z_log2)};
    @(posedge clk);
    ctab_wr_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------- watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    if (bnf_chk_pkg::chk_errors != 0) begin
      $display("TEST FAILED: %s: watchdog after %0d cycles; first checker failure: %s", TEST_NAME,
               WATCHDOG, bnf_chk_pkg::chk_first_msg);
    end else begin
      $display("TEST FAILED: %s: watchdog after %0d cycles", TEST_NAME, WATCHDOG);
    end
    $fatal(1);
  end

  // ---------------------------------------------------------------- the test
  `include "bnf_flash_smoke_hold.svh"
  `include "bnf_flash_smoke_susp.svh"
  `include "bnf_flash_smoke_susp_wd.svh"
  `include "bnf_flash_smoke_mp.svh"
  `include "bnf_flash_smoke_cache.svh"
  `include "bnf_flash_smoke_done_mp.svh"
  `include "bnf_flash_smoke_ctx_busy.svh"
  `include "bnf_flash_smoke_test.svh"

endmodule
