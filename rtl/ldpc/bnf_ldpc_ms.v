// bnf_ldpc_ms: layered offset min-sum LDPC decoder ("Layered min-sum decoder" page).
//
// Function: decodes hard or soft jobs with the layered offset min-sum rule, CPC circulants per
//   cycle in a five-stage node pipeline, two codewords in flight with alternating layers. The
//   posterior read-after-write hazard between layers of one codeword is forwarded from the write
//   pipeline or stalls; results are bit-exact with the reference model.
// Handshakes (valid/ready): ms_job_* accepts a job while the loader is idle, a context is free,
//   the combiner holds the pair's record (sc_pair_*; ms_pair_take on acceptance) and ctab_hold
//   does not mark its code; the load takes the record's sc_pair_n_b columns from sc_llr_* (one
//   per beat; none for 0: the code was never loaded). On success the K_b * Z / AXI_DW words go
//   to ms_wr_* (slot wb_slot) before the result; ms_res_* carries ctx, ok, iter in completion
//   order (match by ctx).
//   A stop at the iteration limit (ms_res_lim, ok = 0) writes its hard decisions back as well.
// Abort: ms_abort_map[ctx] ends a loading job at once (the rest of its stream is dropped) and a
//   decoding job at its next iteration decision (ok = 0, ms_res_abort = 1, nothing written).
// Code table: from the ctab_wr_* broadcast (row-major view); ms_code_busy[k] from a job's
//   acceptance through its result. cfg_ms_* are sampled when a job is accepted.
// Counters: while a context decodes, ms_edges_offered += CPC * Z_MAX and ms_edges_used += Z per
//   posterior write each cycle; they stop before offered wraps; perf_clear zeroes them.
// Latency: a layer of n pairs takes n cycles to read; its posteriors are written from 8 cycles
//   after its last read; the "Node pipeline" section of the decoder page has the stage table.
`include "bnf_assert.vh"

module bnf_ldpc_ms #(
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer BR_MAX    = 14,
    parameter integer NUM_CODES = 4,
    parameter integer AXI_DW    = 128,
    parameter integer CPC       = 2,
    parameter integer BUF_SLOTS = 128
) (
    // clock and reset
    input  wire                                       clk,
    input  wire                                       rst_n,
    // code-table broadcast
    input  wire                                       ctab_wr_valid,
    input  wire [                                1:0] ctab_wr_code,
    input  wire [                               12:0] ctab_wr_addr,
    input  wire [                               31:0] ctab_wr_data,
    // codes with a code-table write in flight: a job of such a code waits
    input  wire [                      NUM_CODES-1:0] ctab_hold,
    output wire [                      NUM_CODES-1:0] ms_code_busy,
    output wire [                      NUM_CODES-1:0] ms_code_reject,
    // job
    input  wire                                       ms_job_valid,
    output wire                                       ms_job_ready,
    input  wire                                       ms_job_soft,
    input  wire [              $clog2(BUF_SLOTS)-1:0] ms_job_wb_slot,
    input  wire [                                1:0] ms_job_code,
    input  wire [              $clog2(BUF_SLOTS)-1:0] ms_job_ctx,
    // the combiner's record of the pair: the job's column count (0: code never loaded)
    input  wire                                       sc_pair_valid,
    input  wire [                                9:0] sc_pair_n_b,
    output wire                                       ms_pair_take,
    // abort: bit c set while recovery context c is aborted
    input  wire [                      BUF_SLOTS-1:0] ms_abort_map,
    // LLR stream of the accepted job
    input  wire                                       sc_llr_valid,
    output wire                                       sc_llr_ready,
    input  wire [                        Z_MAX*3-1:0] sc_llr_data,
    input  wire                                       sc_llr_last,
    // result
    output wire                                       ms_res_valid,
    input  wire                                       ms_res_ready,
    output wire [              $clog2(BUF_SLOTS)-1:0] ms_res_ctx,
    output wire                                       ms_res_ok,
    output wire                                       ms_res_abort,
    output wire                                       ms_res_lim,
    output wire [                                5:0] ms_res_iter,
    // buffer write port
    output wire                                       ms_wr_valid,
    input  wire                                       ms_wr_ready,
    output wire [              $clog2(BUF_SLOTS)-1:0] ms_wr_slot,
    output wire [$clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ms_wr_word,
    output wire [                         AXI_DW-1:0] ms_wr_data,
    // configuration
    input  wire [                                5:0] cfg_ms_max_iter,
    input  wire [                                2:0] cfg_ms_offset,
    input  wire [                                6:0] cfg_ms_hard_mag,
    input  wire [                               27:0] cfg_ms_soft_mag,
    // performance counters
    input  wire                                       perf_clear,
    output wire [                               31:0] ms_edges_used,
    output wire [                               31:0] ms_edges_offered
);

  // Code-table image word address: 13 bits ("Codec unit ports"; the boot image reaches 4,735).
  localparam integer CTAB_AW = 13;
  localparam integer COLW = $clog2(BC_MAX);
  localparam integer ZW = $clog2(Z_MAX);
  localparam integer BAW = $clog2(BC_MAX / CPC);
  localparam integer PAW = $clog2((4 * BC_MAX + 2 * BR_MAX) / CPC);
  localparam integer LAYW = (BR_MAX > 1) ? $clog2(BR_MAX) : 1;
  localparam integer CODEW = (NUM_CODES > 1) ? $clog2(NUM_CODES) : 1;
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  // Q store depth (two layers of ROW_W_MAX = 64 edges) and finalize buffer depth.
  localparam integer Q_DEPTH = 128;
  localparam integer LAY_MAX = 4;
  localparam integer OFFER_PER_CYCLE = CPC * Z_MAX;

  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_z_max, Z_MAX >= 2 && (1 << ZW) == Z_MAX && Z_MAX <= AXI_DW)
  `BNF_ELAB_CHECK(g_chk_bc, BC_MAX % CPC == 0 && BC_MAX <= 1024)
  `BNF_ELAB_CHECK(g_chk_br, BR_MAX >= 4 && BR_MAX <= 255)
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 2)

  // ---------------------------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------------------------
  // code table
  wire [   NUM_CODES-1:0] ms_hd_usable;
  wire [   NUM_CODES-1:0] ms_hd_reject;
  wire [ NUM_CODES*4-1:0] ms_hd_z_log2;
  wire [ NUM_CODES*8-1:0] ms_hd_m_b;
  wire [NUM_CODES*10-1:0] ms_hd_k_b;
  wire [NUM_CODES*12-1:0] ms_hd_n_row;
  wire                    ms_ct_rd_en;
  wire [       CODEW-1:0] ms_ct_rd_code;
  wire [         PAW-1:0] ms_ct_rd_pair;
  wire                    ms_ct_rd_block;
  wire [         CPC-1:0] ms_ct_rd_last;
  wire [         CPC-1:0] ms_ct_rd_valid;
  wire [    CPC*COLW-1:0] ms_ct_rd_col;
  wire [      CPC*ZW-1:0] ms_ct_rd_shift;
  // contexts
  wire [             1:0] ms_cx_run;
  wire [             1:0] ms_cx_fetch;
  wire [             1:0] ms_cx_start;
  wire [             1:0] ms_cx_squash;
  wire [     2*CODEW-1:0] ms_cx_code;
  wire [       2*PAW-1:0] ms_cx_last_pair;
  wire [            15:0] ms_cx_m_b;
  wire [             7:0] ms_cx_z_log2;
  wire [            11:0] ms_cx_dec_cnt;
  wire [            11:0] ms_cx_max_iter;
  wire [             5:0] ms_cx_offset;
  // fetch
  wire [             1:0] ms_fe_avail;
  wire [       2*PAW-1:0] ms_fe_pair;
  wire [             1:0] ms_fe_last;
  wire [       2*CPC-1:0] ms_fe_valid;
  wire [  2*CPC*COLW-1:0] ms_fe_col;
  wire [    2*CPC*ZW-1:0] ms_fe_shift;
  wire [             1:0] ms_fe_pop;
  // issue
  wire                    ms_lay_start;
  wire                    ms_lay_start_ctx;
  wire [         CPC-1:0] ms_i1_rd_en;
  wire [     CPC*BAW-1:0] ms_i1_rd_addr;
  wire                    ms_i1_v;
  wire                    ms_i1_go;
  wire                    ms_i1_ctx;
  wire [         PAW-1:0] ms_i1_pair;
  wire [         CPC-1:0] ms_i1_lv;
  wire [       CPC*6-1:0] ms_i1_e;
  wire [    CPC*COLW-1:0] ms_i1_col;
  wire [      CPC*ZW-1:0] ms_i1_shift;
  wire                    ms_i1_first;
  wire                    ms_i1_last;
  wire [        LAYW-1:0] ms_i1_layer;
  wire [             5:0] ms_i1_iter;
  wire                    ms_i1_lay_eoi;
  wire [         CPC-1:0] ms_i1_fwd;
  // posteriors and node
  wire [ CPC*Z_MAX*8-1:0] ms_p_s2;
  wire                    ms_qs_wr_en;
  wire [ CPC*Z_MAX*9-1:0] ms_qs_data;
  wire [         CPC-1:0] ms_qs_lv;
  wire [       CPC*6-1:0] ms_qs_e;
  wire [    CPC*COLW-1:0] ms_qs_col;
  wire [      CPC*ZW-1:0] ms_qs_shift;
  wire                    ms_f_v;
  wire                    ms_f_ctx;
  wire [             5:0] ms_f_iter;
  wire                    ms_f_lay_eoi;
  wire [             6:0] ms_f_npairs;
  wire [    Z_MAX*17-1:0] ms_f_msg;
  wire                    ms_f_lay_ok;
  // write pipeline
  wire                    ms_q_release;
  wire                    ms_fin_release;
  wire [         CPC-1:0] ms_w2_lv;
  wire                    ms_w2_ctx;
  wire [    CPC*COLW-1:0] ms_w2_col;
  wire [         CPC-1:0] ms_w3_lv;
  wire [         CPC-1:0] ms_w3_wr_en;
  wire                    ms_w3_ctx;
  wire [    CPC*COLW-1:0] ms_w3_col;
  wire [     CPC*BAW-1:0] ms_w3_addr;
  wire [ CPC*Z_MAX*8-1:0] ms_w3_data;
  wire                    ms_w3_ev_v;
  wire                    ms_w3_ev_ctx;
  wire                    ms_w3_ev_chg;
  wire                    ms_w3_ev_lastp;
  wire                    ms_w3_ev_eoi;
  wire [             5:0] ms_w3_ev_iter;
  // loader and write-back
  wire                    ms_ld_go;
  wire                    ms_ld_go_ctx;
  wire                    ms_ld_go_soft;
  wire [             9:0] ms_ld_go_n_b;
  wire                    ms_ld_en;
  wire                    ms_ld_ctx;
  wire                    ms_ld_lane;
  wire [         BAW-1:0] ms_ld_addr;
  wire [     Z_MAX*8-1:0] ms_ld_data;
  wire                    ms_ld_done;
  wire                    ms_ld_done_ctx;
  wire                    ms_ld_busy;
  wire                    ms_ld_cut;
  wire                    ms_out_busy;
  wire                    ms_out_go;
  wire                    ms_out_go_ctx;
  wire [             9:0] ms_out_go_k_b;
  wire [             3:0] ms_out_go_z_log2;
  wire [      SLOT_W-1:0] ms_out_go_slot;
  wire                    ms_out_done;
  wire                    ms_out_done_ctx;
  wire                    ms_wb_rd_en;
  wire                    ms_wb_ctx;
  wire                    ms_wb_lane;
  wire [         BAW-1:0] ms_wb_addr;
  wire [     Z_MAX*8-1:0] ms_wb_data;

  // ---------------------------------------------------------------------------------------------
  // Submodules
  // ---------------------------------------------------------------------------------------------
  bnf_ldpc_ms_ctab #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BR_MAX   (BR_MAX),
      .NUM_CODES(NUM_CODES),
      .CPC      (CPC),
      .CTAB_AW  (CTAB_AW)
  ) u_ctab (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctab_wr_valid(ctab_wr_valid),
      .ctab_wr_code (ctab_wr_code),
      .ctab_wr_addr (ctab_wr_addr),
      .ctab_wr_data (ctab_wr_data),
      .hd_usable    (ms_hd_usable),
      .hd_reject    (ms_hd_reject),
      .hd_z_log2    (ms_hd_z_log2),
      .hd_m_b       (ms_hd_m_b),
      .hd_k_b       (ms_hd_k_b),
      .hd_n_row     (ms_hd_n_row),
      .rd_en        (ms_ct_rd_en),
      .rd_code      (ms_ct_rd_code),
      .rd_pair      (ms_ct_rd_pair),
      .rd_block     (ms_ct_rd_block),
      .rd_last      (ms_ct_rd_last),
      .rd_valid     (ms_ct_rd_valid),
      .rd_col       (ms_ct_rd_col),
      .rd_shift     (ms_ct_rd_shift)
  );

  bnf_ldpc_ms_ctx #(
      .BC_MAX   (BC_MAX),
      .BR_MAX   (BR_MAX),
      .NUM_CODES(NUM_CODES),
      .CPC      (CPC),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_ctx (
      .clk           (clk),
      .rst_n         (rst_n),
      .ms_job_valid  (ms_job_valid),
      .ms_job_ready  (ms_job_ready),
      .ms_job_soft   (ms_job_soft),
      .ms_job_wb_slot(ms_job_wb_slot),
      .ms_job_code   (ms_job_code),
      .ms_job_ctx    (ms_job_ctx),
      .pr_valid      (sc_pair_valid),
      .pr_n_b        (sc_pair_n_b),
      .pr_take       (ms_pair_take),
      .ms_res_valid  (ms_res_valid),
      .ms_res_ready  (ms_res_ready),
      .ms_res_ctx    (ms_res_ctx),
      .ms_res_ok     (ms_res_ok),
      .ms_res_abort  (ms_res_abort),
      .ms_res_lim    (ms_res_lim),
      .ab_map        (ms_abort_map),
      .ms_res_iter   (ms_res_iter),
      .hd_usable     (ms_hd_usable),
      .hd_z_log2     (ms_hd_z_log2),
      .hd_m_b        (ms_hd_m_b),
      .hd_k_b        (ms_hd_k_b),
      .hd_n_row      (ms_hd_n_row),
      .ms_code_busy  (ms_code_busy),
      .ctab_hold     (ctab_hold),
      .cfg_max_iter  (cfg_ms_max_iter),
      .cfg_offset    (cfg_ms_offset),
      .cx_max_iter   (ms_cx_max_iter),
      .cx_offset     (ms_cx_offset),
      .ld_go         (ms_ld_go),
      .ld_go_ctx     (ms_ld_go_ctx),
      .ld_go_soft    (ms_ld_go_soft),
      .ld_go_n_b     (ms_ld_go_n_b),
      .ld_done       (ms_ld_done),
      .ld_done_ctx   (ms_ld_done_ctx),
      .ld_busy       (ms_ld_busy),
      .ld_cut        (ms_ld_cut),
      .lay_start     (ms_lay_start),
      .lay_start_ctx (ms_lay_start_ctx),
      .f_v           (ms_f_v),
      .f_ctx         (ms_f_ctx),
      .f_iter        (ms_f_iter),
      .f_lay_ok      (ms_f_lay_ok),
      .w3_ev_v       (ms_w3_ev_v),
      .w3_ev_ctx     (ms_w3_ev_ctx),
      .w3_ev_chg     (ms_w3_ev_chg),
      .w3_ev_lastp   (ms_w3_ev_lastp),
      .w3_ev_eoi     (ms_w3_ev_eoi),
      .w3_ev_iter    (ms_w3_ev_iter),
      .cx_run        (ms_cx_run),
      .cx_fetch      (ms_cx_fetch),
      .cx_start      (ms_cx_start),
      .cx_squash     (ms_cx_squash),
      .cx_code       (ms_cx_code),
      .cx_last_pair  (ms_cx_last_pair),
      .cx_m_b        (ms_cx_m_b),
      .cx_z_log2     (ms_cx_z_log2),
      .cx_dec_cnt    (ms_cx_dec_cnt),
      .out_busy      (ms_out_busy),
      .out_go        (ms_out_go),
      .out_go_ctx    (ms_out_go_ctx),
      .out_go_k_b    (ms_out_go_k_b),
      .out_go_z_log2 (ms_out_go_z_log2),
      .out_go_slot   (ms_out_go_slot),
      .out_done      (ms_out_done),
      .out_done_ctx  (ms_out_done_ctx)
  );

  bnf_ldpc_ms_fetch #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BR_MAX   (BR_MAX),
      .NUM_CODES(NUM_CODES),
      .CPC      (CPC)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_run      (ms_cx_fetch),
      .fe_code     (ms_cx_code),
      .fe_last_pair(ms_cx_last_pair),
      .ct_rd_en    (ms_ct_rd_en),
      .ct_rd_code  (ms_ct_rd_code),
      .ct_rd_pair  (ms_ct_rd_pair),
      .ct_rd_block (ms_ct_rd_block),
      .ct_rd_last  (ms_ct_rd_last),
      .ct_rd_valid (ms_ct_rd_valid),
      .ct_rd_col   (ms_ct_rd_col),
      .ct_rd_shift (ms_ct_rd_shift),
      .fe_avail    (ms_fe_avail),
      .fe_pair     (ms_fe_pair),
      .fe_last     (ms_fe_last),
      .fe_valid    (ms_fe_valid),
      .fe_col      (ms_fe_col),
      .fe_shift    (ms_fe_shift),
      .fe_pop      (ms_fe_pop)
  );

  bnf_ldpc_ms_issue #(
      .Z_MAX  (Z_MAX),
      .BC_MAX (BC_MAX),
      .BR_MAX (BR_MAX),
      .CPC    (CPC),
      .Q_DEPTH(Q_DEPTH),
      .LAY_MAX(LAY_MAX)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .cx_run       (ms_cx_run),
      .cx_start     (ms_cx_start),
      .cx_m_b       (ms_cx_m_b),
      .cx_dec_cnt   (ms_cx_dec_cnt),
      .cx_max_iter  (ms_cx_max_iter),
      .lay_start    (ms_lay_start),
      .lay_start_ctx(ms_lay_start_ctx),
      .fe_avail     (ms_fe_avail),
      .fe_pair      (ms_fe_pair),
      .fe_last      (ms_fe_last),
      .fe_valid     (ms_fe_valid),
      .fe_col       (ms_fe_col),
      .fe_shift     (ms_fe_shift),
      .fe_pop       (ms_fe_pop),
      .q_release    (ms_q_release),
      .fin_release  (ms_fin_release),
      .w2_lv        (ms_w2_lv),
      .w2_ctx       (ms_w2_ctx),
      .w2_col       (ms_w2_col),
      .w3_lv        (ms_w3_lv),
      .w3_ctx       (ms_w3_ctx),
      .w3_col       (ms_w3_col),
      .i1_rd_en     (ms_i1_rd_en),
      .i1_rd_addr   (ms_i1_rd_addr),
      .i1_v         (ms_i1_v),
      .i1_go        (ms_i1_go),
      .i1_ctx       (ms_i1_ctx),
      .i1_pair      (ms_i1_pair),
      .i1_lv        (ms_i1_lv),
      .i1_e         (ms_i1_e),
      .i1_col       (ms_i1_col),
      .i1_shift     (ms_i1_shift),
      .i1_first     (ms_i1_first),
      .i1_last      (ms_i1_last),
      .i1_layer     (ms_i1_layer),
      .i1_iter      (ms_i1_iter),
      .i1_lay_eoi   (ms_i1_lay_eoi),
      .i1_fwd       (ms_i1_fwd)
  );

  bnf_ldpc_ms_post #(
      .Z_MAX (Z_MAX),
      .BC_MAX(BC_MAX),
      .CPC   (CPC)
  ) u_post (
      .clk       (clk),
      .rst_n     (rst_n),
      .i1_rd_en  (ms_i1_rd_en),
      .i1_ctx    (ms_i1_ctx),
      .i1_rd_addr(ms_i1_rd_addr),
      .i1_go     (ms_i1_go),
      .i1_fwd    (ms_i1_fwd),
      .p_s2      (ms_p_s2),
      .w3_wr_en  (ms_w3_wr_en),
      .w3_ctx    (ms_w3_ctx),
      .w3_addr   (ms_w3_addr),
      .w3_data   (ms_w3_data),
      .ld_en     (ms_ld_en),
      .ld_ctx    (ms_ld_ctx),
      .ld_lane   (ms_ld_lane),
      .ld_addr   (ms_ld_addr),
      .ld_data   (ms_ld_data),
      .wb_rd_en  (ms_wb_rd_en),
      .wb_ctx    (ms_wb_ctx),
      .wb_lane   (ms_wb_lane),
      .wb_addr   (ms_wb_addr),
      .wb_data   (ms_wb_data)
  );

  bnf_ldpc_ms_node #(
      .Z_MAX (Z_MAX),
      .BC_MAX(BC_MAX),
      .BR_MAX(BR_MAX),
      .CPC   (CPC)
  ) u_node (
      .clk       (clk),
      .rst_n     (rst_n),
      .i1_v      (ms_i1_v),
      .i1_go     (ms_i1_go),
      .i1_ctx    (ms_i1_ctx),
      .i1_pair   (ms_i1_pair),
      .i1_lv     (ms_i1_lv),
      .i1_e      (ms_i1_e),
      .i1_col    (ms_i1_col),
      .i1_shift  (ms_i1_shift),
      .i1_first  (ms_i1_first),
      .i1_last   (ms_i1_last),
      .i1_layer  (ms_i1_layer),
      .i1_iter   (ms_i1_iter),
      .i1_lay_eoi(ms_i1_lay_eoi),
      .p_s2      (ms_p_s2),
      .cx_z_log2 (ms_cx_z_log2),
      .cx_offset (ms_cx_offset),
      .qs_wr_en  (ms_qs_wr_en),
      .qs_data   (ms_qs_data),
      .qs_lv     (ms_qs_lv),
      .qs_e      (ms_qs_e),
      .qs_col    (ms_qs_col),
      .qs_shift  (ms_qs_shift),
      .f_v       (ms_f_v),
      .f_ctx     (ms_f_ctx),
      .f_iter    (ms_f_iter),
      .f_lay_eoi (ms_f_lay_eoi),
      .f_npairs  (ms_f_npairs),
      .f_msg     (ms_f_msg),
      .f_lay_ok  (ms_f_lay_ok)
  );

  bnf_ldpc_ms_wr #(
      .Z_MAX  (Z_MAX),
      .BC_MAX (BC_MAX),
      .CPC    (CPC),
      .Q_DEPTH(Q_DEPTH),
      .LAY_MAX(LAY_MAX)
  ) u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .qs_wr_en   (ms_qs_wr_en),
      .qs_data    (ms_qs_data),
      .qs_lv      (ms_qs_lv),
      .qs_e       (ms_qs_e),
      .qs_col     (ms_qs_col),
      .qs_shift   (ms_qs_shift),
      .f_v        (ms_f_v),
      .f_ctx      (ms_f_ctx),
      .f_iter     (ms_f_iter),
      .f_lay_eoi  (ms_f_lay_eoi),
      .f_npairs   (ms_f_npairs),
      .f_msg      (ms_f_msg),
      .cx_z_log2  (ms_cx_z_log2),
      .cx_squash  (ms_cx_squash),
      .q_release  (ms_q_release),
      .fin_release(ms_fin_release),
      .w2_lv      (ms_w2_lv),
      .w2_ctx     (ms_w2_ctx),
      .w2_col     (ms_w2_col),
      .w3_lv      (ms_w3_lv),
      .w3_wr_en   (ms_w3_wr_en),
      .w3_ctx     (ms_w3_ctx),
      .w3_col     (ms_w3_col),
      .w3_addr    (ms_w3_addr),
      .w3_data    (ms_w3_data),
      .w3_ev_v    (ms_w3_ev_v),
      .w3_ev_ctx  (ms_w3_ev_ctx),
      .w3_ev_chg  (ms_w3_ev_chg),
      .w3_ev_lastp(ms_w3_ev_lastp),
      .w3_ev_eoi  (ms_w3_ev_eoi),
      .w3_ev_iter (ms_w3_ev_iter)
  );

  bnf_ldpc_ms_load #(
      .Z_MAX (Z_MAX),
      .BC_MAX(BC_MAX),
      .CPC   (CPC)
  ) u_load (
      .clk            (clk),
      .rst_n          (rst_n),
      .ld_go          (ms_ld_go),
      .ld_go_ctx      (ms_ld_go_ctx),
      .ld_go_soft     (ms_ld_go_soft),
      .ld_go_n_b      (ms_ld_go_n_b),
      .ld_cut         (ms_ld_cut),
      .ld_busy        (ms_ld_busy),
      .sc_llr_valid   (sc_llr_valid),
      .sc_llr_ready   (sc_llr_ready),
      .sc_llr_data    (sc_llr_data),
      .sc_llr_last    (sc_llr_last),
      .cfg_ms_hard_mag(cfg_ms_hard_mag),
      .cfg_ms_soft_mag(cfg_ms_soft_mag),
      .ld_en          (ms_ld_en),
      .ld_ctx         (ms_ld_ctx),
      .ld_lane        (ms_ld_lane),
      .ld_addr        (ms_ld_addr),
      .ld_data        (ms_ld_data),
      .ld_done        (ms_ld_done),
      .ld_done_ctx    (ms_ld_done_ctx)
  );

  bnf_ldpc_ms_out #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .CPC      (CPC),
      .AXI_DW   (AXI_DW),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .out_go       (ms_out_go),
      .out_go_ctx   (ms_out_go_ctx),
      .out_go_k_b   (ms_out_go_k_b),
      .out_go_z_log2(ms_out_go_z_log2),
      .out_go_slot  (ms_out_go_slot),
      .out_busy     (ms_out_busy),
      .out_done     (ms_out_done),
      .out_done_ctx (ms_out_done_ctx),
      .wb_rd_en     (ms_wb_rd_en),
      .wb_ctx       (ms_wb_ctx),
      .wb_lane      (ms_wb_lane),
      .wb_addr      (ms_wb_addr),
      .wb_data      (ms_wb_data),
      .ms_wr_valid  (ms_wr_valid),
      .ms_wr_ready  (ms_wr_ready),
      .ms_wr_slot   (ms_wr_slot),
      .ms_wr_word   (ms_wr_word),
      .ms_wr_data   (ms_wr_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Edge-update counters
  // ---------------------------------------------------------------------------------------------
  reg  [31:0] ms_used_q;
  reg  [31:0] ms_offered_q;
  wire        ms_decoding;
  wire [32:0] ms_offered_next;
  wire [ 1:0] ms_w3_nlanes;
  wire [ 3:0] ms_w3_zl;
  wire [31:0] ms_used_inc;

  assign ms_decoding = |ms_cx_run;
  assign ms_offered_next = {1'b0, ms_offered_q} + OFFER_PER_CYCLE;
  assign ms_w3_nlanes    = (CPC > 1) ? ({1'b0, ms_w3_wr_en[0]} + {1'b0, ms_w3_wr_en[CPC-1]}) :
                                       {1'b0, ms_w3_wr_en[0]};
  assign ms_w3_zl = ms_w3_ctx ? ms_cx_z_log2[7:4] : ms_cx_z_log2[3:0];
  assign ms_used_inc = {30'd0, ms_w3_nlanes} << ms_w3_zl;

  // Both counters stop together before offered would wrap, so used / offered stays exact.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_used_q    <= 32'd0;
      ms_offered_q <= 32'd0;
    end else if (perf_clear) begin
      ms_used_q    <= 32'd0;
      ms_offered_q <= 32'd0;
    end else if (ms_decoding && !ms_offered_next[32]) begin
      ms_used_q    <= ms_used_q + ms_used_inc;
      ms_offered_q <= ms_offered_next[31:0];
    end
  end

  assign ms_edges_used    = ms_used_q;
  assign ms_edges_offered = ms_offered_q;

  // Codes the code-table copy rejected (for the register file's CTAB_STATUS).
  assign ms_code_reject = ms_hd_reject;

endmodule
