// bnf_bch_rd: read path of the outer BCH code: a result stage per LDPC decoder and the shared
// correction engine, between the decoders and the recovery controller.
//
// Function: one bnf_bch_join per bit-flip decoder (syndromes of its ingest and write-back
//   streams) and one for the min-sum decoder (write-back stream); each observes its decoder's
//   job acceptances (t from cfg_bch_t of the job's code), its buffer read data and writes,
//   takes its decoder's result and passes it on with the bch flag. Their correction jobs go to
//   one bnf_bch_eng (job port b for bit-flip decoder b, port NUM_BF for the min-sum decoder),
//   which reads and writes single slot words on the buffer agent port bc and reports on
//   bc_res (ms: the job came from the min-sum decoder).
// Latency: see bnf_bch_join (a result two cycles later than without it while the syndromes are
//   there) and bnf_bch_eng.
// Handshakes: valid/ready; stream observations are transfers (valid and ready). ev_* are
//   pulses for the BCH counters (at most one of each per cycle: the recovery controller takes
//   one result per cycle).
`include "bnf_assert.vh"

module bnf_bch_rd #(
    parameter integer NUM_BF    = 2,
    parameter integer NUM_CODES = 4,
    parameter integer AXI_DW    = 128,
    parameter integer T_MAX     = 8,
    parameter integer P         = 16,
    parameter integer WORD_W    = 8,
    parameter integer SLOT_W    = 7,
    parameter integer CTX_W     = 7
) (
    // clock and reset
    input  wire                     clk,
    input  wire                     rst_n,
    // configuration: BCH_CTRL.en, strength per code (code c in [4c+3:4c])
    input  wire                     cfg_en,
    input  wire [  4*NUM_CODES-1:0] cfg_bch_t,
    // bit-flip decoders: job acceptance, read data and writes (observed)
    input  wire [       NUM_BF-1:0] bf_job_fire,
    input  wire [NUM_BF*SLOT_W-1:0] bf_job_slot,
    input  wire [     NUM_BF*2-1:0] bf_job_code,
    input  wire [ NUM_BF*CTX_W-1:0] bf_job_ctx,
    input  wire [       NUM_BF-1:0] bf_rdat_fire,
    input  wire [NUM_BF*AXI_DW-1:0] bf_rdat_data,
    input  wire [       NUM_BF-1:0] bf_wr_fire,
    input  wire [NUM_BF*SLOT_W-1:0] bf_wr_slot,
    input  wire [NUM_BF*WORD_W-1:0] bf_wr_word,
    input  wire [NUM_BF*AXI_DW-1:0] bf_wr_data,
    // bit-flip decoder results (in) and results to the recovery controller (out)
    input  wire [       NUM_BF-1:0] bfd_res_valid,
    output wire [       NUM_BF-1:0] bfd_res_ready,
    input  wire [ NUM_BF*CTX_W-1:0] bfd_res_ctx,
    input  wire [       NUM_BF-1:0] bfd_res_ok,
    input  wire [       NUM_BF-1:0] bfd_res_abort,
    input  wire [     NUM_BF*6-1:0] bfd_res_iter,
    input  wire [    NUM_BF*16-1:0] bfd_res_flips,
    output wire [       NUM_BF-1:0] bf_res_valid,
    input  wire [       NUM_BF-1:0] bf_res_ready,
    output wire [ NUM_BF*CTX_W-1:0] bf_res_ctx,
    output wire [       NUM_BF-1:0] bf_res_ok,
    output wire [       NUM_BF-1:0] bf_res_abort,
    output wire [     NUM_BF*6-1:0] bf_res_iter,
    output wire [    NUM_BF*16-1:0] bf_res_flips,
    output wire [       NUM_BF-1:0] bf_res_bch,
    // min-sum decoder: job acceptance and writes (observed)
    input  wire                     ms_job_fire,
    input  wire [       SLOT_W-1:0] ms_job_wb_slot,
    input  wire [              1:0] ms_job_code,
    input  wire [        CTX_W-1:0] ms_job_ctx,
    input  wire                     ms_wr_fire,
    input  wire [       SLOT_W-1:0] ms_wr_slot,
    input  wire [       WORD_W-1:0] ms_wr_word,
    input  wire [       AXI_DW-1:0] ms_wr_data,
    // min-sum decoder result (in) and result to the recovery controller (out)
    input  wire                     msd_res_valid,
    output wire                     msd_res_ready,
    input  wire [        CTX_W-1:0] msd_res_ctx,
    input  wire                     msd_res_ok,
    input  wire                     msd_res_abort,
    input  wire                     msd_res_lim,
    input  wire [              5:0] msd_res_iter,
    output wire                     ms_res_valid,
    input  wire                     ms_res_ready,
    output wire [        CTX_W-1:0] ms_res_ctx,
    output wire                     ms_res_ok,
    output wire                     ms_res_abort,
    output wire [              5:0] ms_res_iter,
    output wire                     ms_res_bch,
    // buffer agent bc: read request, read data, write
    output wire                     bc_rreq_valid,
    input  wire                     bc_rreq_ready,
    output wire [       SLOT_W-1:0] bc_rreq_slot,
    output wire [       WORD_W-1:0] bc_rreq_word,
    output wire [       WORD_W-1:0] bc_rreq_len,
    input  wire                     bc_rdat_valid,
    output wire                     bc_rdat_ready,
    input  wire [       AXI_DW-1:0] bc_rdat_data,
    input  wire                     bc_rdat_last,
    output wire                     bc_wr_valid,
    input  wire                     bc_wr_ready,
    output wire [       SLOT_W-1:0] bc_wr_slot,
    output wire [       WORD_W-1:0] bc_wr_word,
    output wire [       AXI_DW-1:0] bc_wr_data,
    // engine result to the recovery controller
    output wire                     bc_res_valid,
    input  wire                     bc_res_ready,
    output wire [        CTX_W-1:0] bc_res_ctx,
    output wire                     bc_res_ok,
    output wire                     bc_res_ms,
    // counter events and status
    output wire                     ev_nz,
    output wire                     ev_corr,
    output wire                     ev_fail,
    output wire [              3:0] ev_nerr,
    output wire [              2:0] sts_queue
);

  `include "bnf_bch_defs.vh"

  localparam integer T_W = $clog2(T_MAX + 1);
  localparam integer SW = BCH_M * T_MAX;
  localparam integer NSRC = NUM_BF + 1;
  localparam integer SRC_W = $clog2(NSRC);
  localparam integer BF_PAY = 22;
  localparam integer Q_DEPTH = 4;

  `BNF_ELAB_CHECK(g_chk_bf, NUM_BF >= 1)
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_q, Q_DEPTH == 4)
  `BNF_ELAB_CHECK(g_chk_t, T_MAX >= 2 && T_MAX <= BCH_T_LIMIT && T_W <= 4)

  // Strength of a code (the register file refuses strengths above T_MAX).
  function [T_W-1:0] f_t(input [15:0] all, input [1:0] code);
    begin
      f_t = all[code*4+:T_W];
    end
  endfunction

  wire [15:0] rd_bch_t16;
  assign rd_bch_t16 = {{(16 - 4 * NUM_CODES) {1'b0}}, cfg_bch_t};

  wire [       NSRC-1:0] rd_job_valid;
  wire [       NSRC-1:0] rd_job_ready;
  wire [    NSRC*SW-1:0] rd_job_syn;
  wire [   NSRC*T_W-1:0] rd_job_t;
  wire [NSRC*SLOT_W-1:0] rd_job_slot;
  wire [ NSRC*CTX_W-1:0] rd_job_ctx;
  wire [       NSRC-1:0] rd_ev_nz;

  // ---------------------------------------------------------------------------------------------
  // Result stages
  // ---------------------------------------------------------------------------------------------
  genvar b;
  generate
    for (b = 0; b < NUM_BF; b = b + 1) begin : g_bf
      wire [BF_PAY-1:0] bf_pay;
      bnf_bch_join #(
          .AXI_DW(AXI_DW),
          .T_MAX (T_MAX),
          .K_BITS(BCH_K_BITS),
          .WORD_W(WORD_W),
          .SLOT_W(SLOT_W),
          .CTX_W (CTX_W),
          .ING   (1),
          .PAY_W (BF_PAY),
          .NENT  (4)
      ) u_join (
          .clk     (clk),
          .rst_n   (rst_n),
          .cfg_en  (cfg_en),
          .jb_fire (bf_job_fire[b]),
          .jb_ctx  (bf_job_ctx[b*CTX_W+:CTX_W]),
          .jb_slot (bf_job_slot[b*SLOT_W+:SLOT_W]),
          .jb_t    (f_t(rd_bch_t16, bf_job_code[b*2+:2])),
          .ig_valid(bf_rdat_fire[b]),
          .ig_data (bf_rdat_data[b*AXI_DW+:AXI_DW]),
          .wb_valid(bf_wr_fire[b]),
          .wb_slot (bf_wr_slot[b*SLOT_W+:SLOT_W]),
          .wb_word (bf_wr_word[b*WORD_W+:WORD_W]),
          .wb_data (bf_wr_data[b*AXI_DW+:AXI_DW]),
          .dr_valid(bfd_res_valid[b]),
          .dr_ready(bfd_res_ready[b]),
          .dr_ctx  (bfd_res_ctx[b*CTX_W+:CTX_W]),
          .dr_ok   (bfd_res_ok[b]),
          .dr_abort(bfd_res_abort[b]),
          .dr_lim  (1'b0),
          .dr_wb   (bfd_res_flips[b*16+:16] != 16'd0),
          .dr_pay  ({bfd_res_iter[b*6+:6], bfd_res_flips[b*16+:16]}),
          .jr_valid(bf_res_valid[b]),
          .jr_ready(bf_res_ready[b]),
          .jr_ctx  (bf_res_ctx[b*CTX_W+:CTX_W]),
          .jr_ok   (bf_res_ok[b]),
          .jr_abort(bf_res_abort[b]),
          .jr_bch  (bf_res_bch[b]),
          .jr_pay  (bf_pay),
          .bj_valid(rd_job_valid[b]),
          .bj_ready(rd_job_ready[b]),
          .bj_syn  (rd_job_syn[b*SW+:SW]),
          .bj_t    (rd_job_t[b*T_W+:T_W]),
          .bj_slot (rd_job_slot[b*SLOT_W+:SLOT_W]),
          .bj_ctx  (rd_job_ctx[b*CTX_W+:CTX_W]),
          .ev_nz   (rd_ev_nz[b])
      );
      assign bf_res_iter[b*6+:6]    = bf_pay[16+:6];
      assign bf_res_flips[b*16+:16] = bf_pay[0+:16];
    end
  endgenerate

  // The min-sum decoder writes back on success and at the iteration limit.
  bnf_bch_join #(
      .AXI_DW(AXI_DW),
      .T_MAX (T_MAX),
      .K_BITS(BCH_K_BITS),
      .WORD_W(WORD_W),
      .SLOT_W(SLOT_W),
      .CTX_W (CTX_W),
      .ING   (0),
      .PAY_W (6),
      .NENT  (4)
  ) u_join_ms (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_en  (cfg_en),
      .jb_fire (ms_job_fire),
      .jb_ctx  (ms_job_ctx),
      .jb_slot (ms_job_wb_slot),
      .jb_t    (f_t(rd_bch_t16, ms_job_code)),
      .ig_valid(1'b0),
      .ig_data ({AXI_DW{1'b0}}),
      .wb_valid(ms_wr_fire),
      .wb_slot (ms_wr_slot),
      .wb_word (ms_wr_word),
      .wb_data (ms_wr_data),
      .dr_valid(msd_res_valid),
      .dr_ready(msd_res_ready),
      .dr_ctx  (msd_res_ctx),
      .dr_ok   (msd_res_ok),
      .dr_abort(msd_res_abort),
      .dr_lim  (msd_res_lim),
      .dr_wb   (1'b1),
      .dr_pay  (msd_res_iter),
      .jr_valid(ms_res_valid),
      .jr_ready(ms_res_ready),
      .jr_ctx  (ms_res_ctx),
      .jr_ok   (ms_res_ok),
      .jr_abort(ms_res_abort),
      .jr_bch  (ms_res_bch),
      .jr_pay  (ms_res_iter),
      .bj_valid(rd_job_valid[NUM_BF]),
      .bj_ready(rd_job_ready[NUM_BF]),
      .bj_syn  (rd_job_syn[NUM_BF*SW+:SW]),
      .bj_t    (rd_job_t[NUM_BF*T_W+:T_W]),
      .bj_slot (rd_job_slot[NUM_BF*SLOT_W+:SLOT_W]),
      .bj_ctx  (rd_job_ctx[NUM_BF*CTX_W+:CTX_W]),
      .ev_nz   (rd_ev_nz[NUM_BF])
  );

  // ---------------------------------------------------------------------------------------------
  // Correction engine
  // ---------------------------------------------------------------------------------------------
  wire [              3:0] rd_res_nerr;
  wire [       SLOT_W-1:0] rd_res_slot;
  wire [        SRC_W-1:0] rd_res_src;
  wire [$clog2(Q_DEPTH):0] rd_q_count;
  wire                     rd_res_fire;
  localparam [SRC_W-1:0] SRC_MS = NUM_BF[SRC_W-1:0];

  bnf_bch_eng #(
      .AXI_DW (AXI_DW),
      .T_MAX  (T_MAX),
      .K_BITS (BCH_K_BITS),
      .P      (P),
      .WORD_W (WORD_W),
      .SLOT_W (SLOT_W),
      .CTX_W  (CTX_W),
      .NUM_SRC(NSRC),
      .Q_DEPTH(Q_DEPTH)
  ) u_eng (
      .clk          (clk),
      .rst_n        (rst_n),
      .bc_job_valid (rd_job_valid),
      .bc_job_ready (rd_job_ready),
      .bc_job_syn   (rd_job_syn),
      .bc_job_t     (rd_job_t),
      .bc_job_slot  (rd_job_slot),
      .bc_job_ctx   (rd_job_ctx),
      .bc_rreq_valid(bc_rreq_valid),
      .bc_rreq_ready(bc_rreq_ready),
      .bc_rreq_slot (bc_rreq_slot),
      .bc_rreq_word (bc_rreq_word),
      .bc_rreq_len  (bc_rreq_len),
      .bc_rdat_valid(bc_rdat_valid),
      .bc_rdat_ready(bc_rdat_ready),
      .bc_rdat_data (bc_rdat_data),
      .bc_rdat_last (bc_rdat_last),
      .bc_wr_valid  (bc_wr_valid),
      .bc_wr_ready  (bc_wr_ready),
      .bc_wr_slot   (bc_wr_slot),
      .bc_wr_word   (bc_wr_word),
      .bc_wr_data   (bc_wr_data),
      .bc_res_valid (bc_res_valid),
      .bc_res_ready (bc_res_ready),
      .bc_res_ok    (bc_res_ok),
      .bc_res_nerr  (rd_res_nerr),
      .bc_res_slot  (rd_res_slot),
      .bc_res_ctx   (bc_res_ctx),
      .bc_res_src   (rd_res_src),
      .bc_q_count   (rd_q_count)
  );

  assign bc_res_ms   = (rd_res_src == SRC_MS);
  assign rd_res_fire = bc_res_valid && bc_res_ready;
  assign ev_nz       = |rd_ev_nz;
  assign ev_corr     = rd_res_fire && bc_res_ok;
  assign ev_fail     = rd_res_fire && !bc_res_ok;
  assign ev_nerr     = rd_res_nerr;
  assign sts_queue   = rd_q_count;

  // The result's slot is the job's (the recovery controller knows it from the context).
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_slot = &{1'b0, rd_res_slot};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
