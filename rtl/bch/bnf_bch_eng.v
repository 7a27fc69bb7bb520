// bnf_bch_eng: the shared BCH correction engine: job queue, Berlekamp-Massey, Chien search and
// read-modify-write correction of the slot.
//
// Function: takes correction jobs (odd syndromes, t, slot, context) from NUM_SRC job ports (one
//   per decoder), queues them, computes the locator (bnf_bch_bm), searches its roots
//   (bnf_bch_chien) and, on success, flips the erroneous bits in the slot: per correction a
//   one-word read, then the write of that word with the mask XORed in. Then the result.
// Structure: round-robin arbiter (bnf_arb_rr) -> job FIFO (bnf_fifo_sync, Q_DEPTH) -> BM ->
//   Chien -> read-modify-write sequencer -> result. The BM takes the next job while the search
//   runs.
// Latency: about 3 t + 4 (queue, BM) + M / P + 4 (search) + per correction the read latency
//   and two cycles, from the job transfer on an idle engine to the result.
// Handshakes: job ports valid/ready (ready is the grant and the FIFO's room); buffer read
//   request, read data and write as the buffer agent port; the result valid/ready, presented
//   only after the job's last write has been accepted.
`include "bnf_assert.vh"

module bnf_bch_eng #(
    parameter integer AXI_DW  = 128,
    parameter integer T_MAX   = 8,
    parameter integer K_BITS  = 16640,
    parameter integer P       = 16,
    parameter integer WORD_W  = 8,
    parameter integer SLOT_W  = 7,
    parameter integer CTX_W   = 7,
    parameter integer NUM_SRC = 3,
    parameter integer Q_DEPTH = 4
) (
    // clock and reset
    input  wire                                 clk,
    input  wire                                 rst_n,
    // jobs, port s in field s
    input  wire [                  NUM_SRC-1:0] bc_job_valid,
    output wire [                  NUM_SRC-1:0] bc_job_ready,
    input  wire [         NUM_SRC*15*T_MAX-1:0] bc_job_syn,
    input  wire [NUM_SRC*$clog2(T_MAX + 1)-1:0] bc_job_t,
    input  wire [           NUM_SRC*SLOT_W-1:0] bc_job_slot,
    input  wire [            NUM_SRC*CTX_W-1:0] bc_job_ctx,
    // buffer agent: read request
    output wire                                 bc_rreq_valid,
    input  wire                                 bc_rreq_ready,
    output wire [                   SLOT_W-1:0] bc_rreq_slot,
    output wire [                   WORD_W-1:0] bc_rreq_word,
    output wire [                   WORD_W-1:0] bc_rreq_len,
    // buffer agent: read data
    input  wire                                 bc_rdat_valid,
    output wire                                 bc_rdat_ready,
    input  wire [                   AXI_DW-1:0] bc_rdat_data,
    // every read is one word long, so each read data beat is its last
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                 bc_rdat_last,
    /* verilator lint_on UNUSEDSIGNAL */
    // buffer agent: write
    output wire                                 bc_wr_valid,
    input  wire                                 bc_wr_ready,
    output wire [                   SLOT_W-1:0] bc_wr_slot,
    output wire [                   WORD_W-1:0] bc_wr_word,
    output wire [                   AXI_DW-1:0] bc_wr_data,
    // result
    output wire                                 bc_res_valid,
    input  wire                                 bc_res_ready,
    output wire                                 bc_res_ok,
    output wire [                          3:0] bc_res_nerr,
    output wire [                   SLOT_W-1:0] bc_res_slot,
    output wire [                    CTX_W-1:0] bc_res_ctx,
    output wire [          $clog2(NUM_SRC)-1:0] bc_res_src,
    // status: jobs in the queue
    output wire [            $clog2(Q_DEPTH):0] bc_q_count
);

  `include "bnf_bch_defs.vh"

  localparam integer W = AXI_DW;
  localparam integer T_W = $clog2(T_MAX + 1);
  localparam integer SW = BCH_M * T_MAX;
  localparam integer LW = BCH_M * (T_MAX + 1);
  localparam integer SRC_W = $clog2(NUM_SRC);
  // Tag through BM and Chien: {source, context, slot}.
  localparam integer TAG_W = SRC_W + CTX_W + SLOT_W;
  localparam integer JOB_W = TAG_W + T_W + SW;
  localparam [1:0] RM_IDLE = 2'd0;
  localparam [1:0] RM_RREQ = 2'd1;
  localparam [1:0] RM_RDAT = 2'd2;
  localparam [1:0] RM_WR = 2'd3;

  `BNF_ELAB_CHECK(g_chk_src, NUM_SRC >= 2)
  `BNF_ELAB_CHECK(g_chk_q, Q_DEPTH >= 2 && (Q_DEPTH & (Q_DEPTH - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_slot, SLOT_W >= 1 && CTX_W >= 1)

  // ---------------------------------------------------------------------------------------------
  // Job ports, arbiter and queue
  // ---------------------------------------------------------------------------------------------
  wire [      NUM_SRC-1:0] eg_gnt;
  // The grant index is observed by the checkers only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        SRC_W-1:0] eg_gnt_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [$clog2(Q_DEPTH):0] eg_q_count;
  wire                     eg_q_wr_ready;
  wire                     eg_q_push;
  reg  [        JOB_W-1:0] eg_q_wr_data;
  wire                     eg_q_rd_valid;
  wire                     eg_q_rd_ready;
  wire [        JOB_W-1:0] eg_q_rd_data;

  bnf_arb_rr #(
      .N(NUM_SRC)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (bc_job_valid),
      .gnt    (eg_gnt),
      .gnt_idx(eg_gnt_idx),
      .adv    (eg_q_push)
  );

  assign eg_q_push    = (|eg_gnt) && eg_q_wr_ready;
  assign bc_job_ready = eg_gnt & {NUM_SRC{eg_q_wr_ready}};

  // Payload of the granted port (one-hot grant: an OR of the masked fields).
  integer s;
  always @* begin
    eg_q_wr_data = {JOB_W{1'b0}};
    for (s = 0; s < NUM_SRC; s = s + 1) begin
      if (eg_gnt[s]) begin
        eg_q_wr_data = eg_q_wr_data | {
          s[SRC_W-1:0],
          bc_job_ctx[s*CTX_W+:CTX_W],
          bc_job_slot[s*SLOT_W+:SLOT_W],
          bc_job_t[s*T_W+:T_W],
          bc_job_syn[s*SW+:SW]
        };
      end
    end
  end

  assign bc_q_count = eg_q_count;

  bnf_fifo_sync #(
      .WIDTH(JOB_W),
      .DEPTH(Q_DEPTH)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(eg_q_push),
      .wr_ready(eg_q_wr_ready),
      .wr_data (eg_q_wr_data),
      .rd_valid(eg_q_rd_valid),
      .rd_ready(eg_q_rd_ready),
      .rd_data (eg_q_rd_data),
      .count   (eg_q_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Berlekamp-Massey and Chien search
  // ---------------------------------------------------------------------------------------------
  wire              eg_bm_valid;
  wire              eg_bm_ready;
  wire [    LW-1:0] eg_bm_loc;
  wire [       3:0] eg_bm_deg;
  wire              eg_bm_fail;
  wire [   T_W-1:0] eg_bm_t;
  wire [ TAG_W-1:0] eg_bm_tag;
  wire              eg_cor_valid;
  wire              eg_cor_ready;
  wire [WORD_W-1:0] eg_cor_word;
  wire [     W-1:0] eg_cor_mask;
  // The read-modify-write needs only the slot field of the correction's tag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ TAG_W-1:0] eg_cor_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              eg_ch_res_valid;
  wire              eg_ch_res_ready;
  wire              eg_ch_res_ok;
  wire [       3:0] eg_ch_res_nerr;
  wire [ TAG_W-1:0] eg_ch_res_tag;

  bnf_bch_bm #(
      .T_MAX(T_MAX),
      .TAG_W(TAG_W)
  ) u_bm (
      .clk         (clk),
      .rst_n       (rst_n),
      .bm_in_valid (eg_q_rd_valid),
      .bm_in_ready (eg_q_rd_ready),
      .bm_in_syn   (eg_q_rd_data[0+:SW]),
      .bm_in_t     (eg_q_rd_data[SW+:T_W]),
      .bm_in_tag   (eg_q_rd_data[SW+T_W+:TAG_W]),
      .bm_out_valid(eg_bm_valid),
      .bm_out_ready(eg_bm_ready),
      .bm_out_loc  (eg_bm_loc),
      .bm_out_deg  (eg_bm_deg),
      .bm_out_fail (eg_bm_fail),
      .bm_out_t    (eg_bm_t),
      .bm_out_tag  (eg_bm_tag)
  );

  bnf_bch_chien #(
      .AXI_DW(AXI_DW),
      .T_MAX (T_MAX),
      .K_BITS(K_BITS),
      .P     (P),
      .WORD_W(WORD_W),
      .TAG_W (TAG_W)
  ) u_chien (
      .clk         (clk),
      .rst_n       (rst_n),
      .ch_in_valid (eg_bm_valid),
      .ch_in_ready (eg_bm_ready),
      .ch_in_loc   (eg_bm_loc),
      .ch_in_deg   (eg_bm_deg),
      .ch_in_fail  (eg_bm_fail),
      .ch_in_t     (eg_bm_t),
      .ch_in_tag   (eg_bm_tag),
      .ch_cor_valid(eg_cor_valid),
      .ch_cor_ready(eg_cor_ready),
      .ch_cor_word (eg_cor_word),
      .ch_cor_mask (eg_cor_mask),
      .ch_cor_tag  (eg_cor_tag),
      .ch_res_valid(eg_ch_res_valid),
      .ch_res_ready(eg_ch_res_ready),
      .ch_res_ok   (eg_ch_res_ok),
      .ch_res_nerr (eg_ch_res_nerr),
      .ch_res_tag  (eg_ch_res_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // Read-modify-write of the slot, one correction at a time
  // ---------------------------------------------------------------------------------------------
  reg  [       1:0] eg_rm_state_q;
  reg  [SLOT_W-1:0] eg_rm_slot_q;
  reg  [WORD_W-1:0] eg_rm_word_q;
  reg  [     W-1:0] eg_rm_mask_q;
  reg  [     W-1:0] eg_rm_data_q;
  wire              eg_rm_take;
  wire              eg_rm_idle;

  assign eg_rm_idle   = (eg_rm_state_q == RM_IDLE);
  assign eg_rm_take   = eg_cor_valid && eg_rm_idle;
  assign eg_cor_ready = eg_rm_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eg_rm_state_q <= RM_IDLE;
    end else begin
      case (eg_rm_state_q)
        RM_IDLE: if (eg_cor_valid) eg_rm_state_q <= RM_RREQ;
        RM_RREQ: if (bc_rreq_ready) eg_rm_state_q <= RM_RDAT;
        RM_RDAT: if (bc_rdat_valid) eg_rm_state_q <= RM_WR;
        RM_WR:   if (bc_wr_ready) eg_rm_state_q <= RM_IDLE;
        default: eg_rm_state_q <= RM_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (eg_rm_take) begin
      eg_rm_slot_q <= eg_cor_tag[0+:SLOT_W];
      eg_rm_word_q <= eg_cor_word;
      eg_rm_mask_q <= eg_cor_mask;
    end
    if (eg_rm_state_q == RM_RDAT && bc_rdat_valid) begin
      eg_rm_data_q <= bc_rdat_data ^ eg_rm_mask_q;
    end
  end

  assign bc_rreq_valid   = (eg_rm_state_q == RM_RREQ);
  assign bc_rreq_slot    = eg_rm_slot_q;
  assign bc_rreq_word    = eg_rm_word_q;
  assign bc_rreq_len     = {WORD_W{1'b0}};
  assign bc_rdat_ready   = (eg_rm_state_q == RM_RDAT);
  assign bc_wr_valid     = (eg_rm_state_q == RM_WR);
  assign bc_wr_slot      = eg_rm_slot_q;
  assign bc_wr_word      = eg_rm_word_q;
  assign bc_wr_data      = eg_rm_data_q;

  // ---------------------------------------------------------------------------------------------
  // Result: after the job's last write (the Chien search offers it after its last correction)
  // ---------------------------------------------------------------------------------------------
  assign bc_res_valid    = eg_ch_res_valid && eg_rm_idle;
  assign eg_ch_res_ready = bc_res_ready && eg_rm_idle;
  assign bc_res_ok       = eg_ch_res_ok;
  assign bc_res_nerr     = eg_ch_res_nerr;
  assign bc_res_slot     = eg_ch_res_tag[0+:SLOT_W];
  assign bc_res_ctx      = eg_ch_res_tag[SLOT_W+:CTX_W];
  assign bc_res_src      = eg_ch_res_tag[SLOT_W+CTX_W+:SRC_W];

endmodule
