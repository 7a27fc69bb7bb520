// bnf_rcv_jobs: the recovery controller's four dispatchers and what goes with them.
//
// Function: one bnf_rcv_disp per queue (Q_BF, Q_MS, Q_RD, Q_DMA): each pops a context id, reads
//   the context's fields (rd_idx out, rd_* and rd_aborted in, one cycle later) and presents the
//   job, or a drop for an aborted context (dd_*, to the event pipeline). Bit-flip jobs go to the
//   decoder chosen from a credit counter per decoder (BF_CREDITS jobs each; an idle decoder
//   first, else one with a free credit); the combiner and min-sum jobs of a context go out
//   together, each on its own handshake; re-reads to the scheduler; sector releases to the DMA.
// Handshakes: valid/ready; a job's valid never depends on its ready; bf_res_* is watched for
//   the credits only.
// Latency: queue head to job valid 2 cycles (pop, context read).
`include "bnf_assert.vh"
module bnf_rcv_jobs #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer NUM_BF      = 2,
    parameter integer BUF_SLOTS   = 128
) (
    // clock and reset
    input wire clk,
    input wire rst_n,
    // queues Q_BF, Q_MS, Q_RD, Q_DMA (bit 0 .. 3)
    input wire [3:0] q_valid,
    input wire [4*$clog2(BUF_SLOTS)-1:0] q_head,
    output wire [3:0] q_pop,
    // context reads (index out, fields in the next cycle)
    output wire [4*$clog2(BUF_SLOTS)-1:0] rd_idx,
    input wire [$clog2(BUF_SLOTS)+1:0] rd_bf,
    input wire [3*$clog2(BUF_SLOTS)+2:0] rd_ms,
    input wire [$clog2(NUM_TAGS)+$clog2(NUM_CH*DIES_PER_CH)+29:0] rd_rdq,
    input wire [$clog2(NUM_TAGS)+$clog2(BUF_SLOTS)+2:0] rd_dma,
    input wire [3:0] rd_aborted,
    // drops of aborted contexts to the event pipeline
    output wire [3:0] dd_valid,
    input wire [3:0] dd_ready,
    output wire [4*$clog2(BUF_SLOTS)-1:0] dd_ctx,
    // bit-flip decoders (jobs; results for the credits)
    output wire [NUM_BF-1:0] bf_job_valid,
    input wire [NUM_BF-1:0] bf_job_ready,
    output wire [NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_job_slot,
    output wire [NUM_BF*2-1:0] bf_job_code,
    output wire [NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_job_ctx,
    input wire [NUM_BF-1:0] bf_res_valid,
    input wire [NUM_BF-1:0] bf_res_ready,
    // soft-read combiner and min-sum decoder jobs
    output wire sc_job_valid,
    input wire sc_job_ready,
    output wire sc_job_soft,
    output wire [$clog2(BUF_SLOTS)-1:0] sc_job_slot0,
    output wire [$clog2(BUF_SLOTS)-1:0] sc_job_slot1,
    output wire [$clog2(BUF_SLOTS)-1:0] sc_job_slot2,
    output wire [1:0] sc_job_code,
    output wire ms_job_valid,
    input wire ms_job_ready,
    output wire ms_job_soft,
    output wire [$clog2(BUF_SLOTS)-1:0] ms_job_wb_slot,
    output wire [1:0] ms_job_code,
    output wire [$clog2(BUF_SLOTS)-1:0] ms_job_ctx,
    // re-read request to the die scheduler
    output wire rc_rd_valid,
    input wire rc_rd_ready,
    output wire [$clog2(NUM_TAGS)-1:0] rc_rd_tag,
    output wire [$clog2(BUF_SLOTS)-1:0] rc_rd_ctx,
    output wire [$clog2(NUM_CH*DIES_PER_CH)-1:0] rc_rd_die,
    output wire [19:0] rc_rd_row,
    output wire [2:0] rc_rd_cw,
    output wire [1:0] rc_rd_code,
    output wire [3:0] rc_rd_oset,
    output wire rc_rd_soft,
    // sector release to the DMA
    output wire rc_s2h_valid,
    input wire rc_s2h_ready,
    output wire [$clog2(NUM_TAGS)-1:0] rc_s2h_tag,
    output wire [$clog2(BUF_SLOTS)-1:0] rc_s2h_ctx,
    output wire [$clog2(BUF_SLOTS)-1:0] rc_s2h_slot,
    output wire [2:0] rc_s2h_cw
);
  localparam integer CTX_W = $clog2(BUF_SLOTS);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DIE_W = $clog2(NUM_CH * DIES_PER_CH);
  localparam integer BF_CREDITS = 2;
  localparam integer BCW = $clog2(BF_CREDITS + 1);
  localparam integer PW_BF = CTX_W + 2;
  localparam integer PW_MS = 3 * CTX_W + 2 + 1;
  localparam integer PW_RD = TAG_W + DIE_W + 20 + 3 + 2 + 4 + 1;
  localparam integer PW_DMA = TAG_W + CTX_W + 3;
  localparam [BCW-1:0] BF_FULL = BF_CREDITS[BCW-1:0];
  `BNF_ELAB_CHECK(g_chk_bf, NUM_BF >= 1)

  // Dispatchers: jobs
  wire                  dp_bf_valid;
  wire                  dp_bf_ready;
  wire [     CTX_W-1:0] dp_bf_ctx;
  wire [     PW_BF-1:0] dp_bf_data;
  wire [    NUM_BF-1:0] dp_bf_sel;
  wire                  dp_ms_valid;
  wire                  dp_ms_ready;
  wire [     CTX_W-1:0] dp_ms_ctx;
  wire [     PW_MS-1:0] dp_ms_data;
  wire                  dp_rdq_valid;
  wire [     CTX_W-1:0] dp_rdq_ctx;
  wire [     PW_RD-1:0] dp_rdq_data;
  wire                  dp_dma_valid;
  wire [     CTX_W-1:0] dp_dma_ctx;
  wire [    PW_DMA-1:0] dp_dma_data;
  wire                  dp_unused_sel;
  wire                  dp_unused_sel_rd;
  wire                  dp_unused_sel_dma;
  // Bit-flip decoder credits and choice
  wire [    NUM_BF-1:0] bc_take;
  wire [    NUM_BF-1:0] bc_give;
  wire [NUM_BF*BCW-1:0] bc_count;
  wire [    NUM_BF-1:0] bc_avail;
  reg  [    NUM_BF-1:0] bc_free_now;
  reg  [    NUM_BF-1:0] bc_idle_now;
  wire [    NUM_BF-1:0] bc_req;
  wire [    NUM_BF-1:0] bc_pick;
  // Combiner and min-sum pair
  reg                   pm_sc_sent_q;
  reg                   pm_ms_sent_q;
  wire                  pm_sc_fire;
  wire                  pm_ms_fire;

  // ---------------------------------------------------------------- dispatcher: bit-flip
  // Decoder credits: BF_CREDITS jobs per decoder (one ingesting while one decodes). The choice
  // is made when the job is formed, from the credits net of a job taken in the same cycle: an
  // idle decoder first, else one with a free credit. The job's valid never depends on a ready.
  genvar d;
  generate
    for (d = 0; d < NUM_BF; d = d + 1) begin : g_bf_credit
      bnf_credit_cnt #(
          .MAX (BF_CREDITS),
          .INIT(BF_CREDITS)
      ) u_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .take (bc_take[d]),
          .give (bc_give[d]),
          .count(bc_count[d*BCW+:BCW]),
          .avail(bc_avail[d])
      );
    end
  endgenerate

  assign bc_take = bf_job_valid & bf_job_ready;
  assign bc_give = bf_res_valid & bf_res_ready;

  integer b;
  always @* begin
    for (b = 0; b < NUM_BF; b = b + 1) begin
      bc_free_now[b] = (bc_count[b*BCW+:BCW] - {{(BCW - 1) {1'b0}}, bc_take[b]}) != {BCW{1'b0}};
      bc_idle_now[b] = (bc_count[b*BCW+:BCW] - {{(BCW - 1) {1'b0}}, bc_take[b]}) == BF_FULL;
    end
  end

  assign bc_req = (|bc_idle_now) ? bc_idle_now : bc_free_now;

  generate
    if (NUM_BF >= 2) begin : g_bf_pick
      wire [$clog2(NUM_BF)-1:0] bc_pick_idx;
      bnf_arb_prio #(
          .N(NUM_BF)
      ) u_pick (
          .req    (bc_req),
          .gnt    (bc_pick),
          .gnt_idx(bc_pick_idx)
      );
      wire bc_unused;
      assign bc_unused = ^bc_pick_idx;
    end else begin : g_bf_one
      assign bc_pick = bc_req;
    end
  endgenerate


  bnf_rcv_disp #(
      .CTX_W(CTX_W),
      .PW   (PW_BF),
      .SELW (NUM_BF)
  ) u_disp_bf (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (q_valid[0]),
      .q_ctx     (q_head[0*CTX_W+:CTX_W]),
      .q_pop     (q_pop[0]),
      .rd_idx    (rd_idx[0*CTX_W+:CTX_W]),
      .rd_data   (rd_bf),
      .rd_aborted(rd_aborted[0]),
      .ld_ok     (|bc_free_now),
      .ld_sel    (bc_pick),
      .job_valid (dp_bf_valid),
      .job_ready (dp_bf_ready),
      .job_ctx   (dp_bf_ctx),
      .job_data  (dp_bf_data),
      .job_sel   (dp_bf_sel),
      .dd_valid  (dd_valid[0]),
      .dd_ready  (dd_ready[0]),
      .dd_ctx    (dd_ctx[0*CTX_W+:CTX_W])
  );

  assign bf_job_valid = {NUM_BF{dp_bf_valid}} & dp_bf_sel;
  assign bf_job_slot  = {NUM_BF{dp_bf_data[PW_BF-1-:CTX_W]}};
  assign bf_job_code  = {NUM_BF{dp_bf_data[1:0]}};
  assign bf_job_ctx   = {NUM_BF{dp_bf_ctx}};
  assign dp_bf_ready  = |(bf_job_ready & dp_bf_sel);

  // ---------------------------------------------------------------- dispatcher: combiner, min-sum
  // The combiner job and the min-sum job of a context go out together, each on its own
  // handshake, so both units see the jobs in the same order.

  bnf_rcv_disp #(
      .CTX_W(CTX_W),
      .PW   (PW_MS),
      .SELW (1)
  ) u_disp_ms (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (q_valid[1]),
      .q_ctx     (q_head[1*CTX_W+:CTX_W]),
      .q_pop     (q_pop[1]),
      .rd_idx    (rd_idx[1*CTX_W+:CTX_W]),
      .rd_data   (rd_ms),
      .rd_aborted(rd_aborted[1]),
      .ld_ok     (1'b1),
      .ld_sel    (1'b1),
      .job_valid (dp_ms_valid),
      .job_ready (dp_ms_ready),
      .job_ctx   (dp_ms_ctx),
      .job_data  (dp_ms_data),
      .job_sel   (dp_unused_sel),
      .dd_valid  (dd_valid[1]),
      .dd_ready  (dd_ready[1]),
      .dd_ctx    (dd_ctx[1*CTX_W+:CTX_W])
  );

  assign pm_sc_fire  = sc_job_valid && sc_job_ready;
  assign pm_ms_fire  = ms_job_valid && ms_job_ready;
  assign dp_ms_ready = (pm_sc_sent_q || pm_sc_fire) && (pm_ms_sent_q || pm_ms_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_sc_sent_q <= 1'b0;
      pm_ms_sent_q <= 1'b0;
    end else if (dp_ms_valid && dp_ms_ready) begin
      pm_sc_sent_q <= 1'b0;
      pm_ms_sent_q <= 1'b0;
    end else begin
      pm_sc_sent_q <= pm_sc_sent_q || pm_sc_fire;
      pm_ms_sent_q <= pm_ms_sent_q || pm_ms_fire;
    end
  end

  assign sc_job_valid = dp_ms_valid && !pm_sc_sent_q;
  assign sc_job_soft = dp_ms_data[0];
  assign sc_job_slot0 = dp_ms_data[PW_MS-1-:CTX_W];
  assign sc_job_slot1 = dp_ms_data[PW_MS-1-CTX_W-:CTX_W];
  assign sc_job_slot2 = dp_ms_data[PW_MS-1-2*CTX_W-:CTX_W];
  assign sc_job_code = dp_ms_data[2:1];
  assign ms_job_valid = dp_ms_valid && !pm_ms_sent_q;
  assign ms_job_soft = dp_ms_data[0];
  assign ms_job_wb_slot = dp_ms_data[PW_MS-1-:CTX_W];
  assign ms_job_code = dp_ms_data[2:1];
  assign ms_job_ctx = dp_ms_ctx;

  // ---------------------------------------------------------------- dispatcher: re-read

  bnf_rcv_disp #(
      .CTX_W(CTX_W),
      .PW   (PW_RD),
      .SELW (1)
  ) u_disp_rd (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (q_valid[2]),
      .q_ctx     (q_head[2*CTX_W+:CTX_W]),
      .q_pop     (q_pop[2]),
      .rd_idx    (rd_idx[2*CTX_W+:CTX_W]),
      .rd_data   (rd_rdq),
      .rd_aborted(rd_aborted[2]),
      .ld_ok     (1'b1),
      .ld_sel    (1'b1),
      .job_valid (dp_rdq_valid),
      .job_ready (rc_rd_ready),
      .job_ctx   (dp_rdq_ctx),
      .job_data  (dp_rdq_data),
      .job_sel   (dp_unused_sel_rd),
      .dd_valid  (dd_valid[2]),
      .dd_ready  (dd_ready[2]),
      .dd_ctx    (dd_ctx[2*CTX_W+:CTX_W])
  );

  assign rc_rd_valid = dp_rdq_valid;
  assign rc_rd_ctx = dp_rdq_ctx;
  assign rc_rd_tag = dp_rdq_data[PW_RD-1-:TAG_W];
  assign rc_rd_die = dp_rdq_data[PW_RD-1-TAG_W-:DIE_W];
  assign rc_rd_row = dp_rdq_data[10+:20];
  assign rc_rd_cw = dp_rdq_data[7+:3];
  assign rc_rd_code = dp_rdq_data[5+:2];
  assign rc_rd_oset = dp_rdq_data[1+:4];
  assign rc_rd_soft = dp_rdq_data[0];

  // ---------------------------------------------------------------- dispatcher: DMA

  bnf_rcv_disp #(
      .CTX_W(CTX_W),
      .PW   (PW_DMA),
      .SELW (1)
  ) u_disp_dma (
      .clk       (clk),
      .rst_n     (rst_n),
      .q_valid   (q_valid[3]),
      .q_ctx     (q_head[3*CTX_W+:CTX_W]),
      .q_pop     (q_pop[3]),
      .rd_idx    (rd_idx[3*CTX_W+:CTX_W]),
      .rd_data   (rd_dma),
      .rd_aborted(rd_aborted[3]),
      .ld_ok     (1'b1),
      .ld_sel    (1'b1),
      .job_valid (dp_dma_valid),
      .job_ready (rc_s2h_ready),
      .job_ctx   (dp_dma_ctx),
      .job_data  (dp_dma_data),
      .job_sel   (dp_unused_sel_dma),
      .dd_valid  (dd_valid[3]),
      .dd_ready  (dd_ready[3]),
      .dd_ctx    (dd_ctx[3*CTX_W+:CTX_W])
  );

  assign rc_s2h_valid = dp_dma_valid;
  assign rc_s2h_ctx   = dp_dma_ctx;
  assign rc_s2h_tag   = dp_dma_data[PW_DMA-1-:TAG_W];
  assign rc_s2h_slot  = dp_dma_data[3+:CTX_W];
  assign rc_s2h_cw    = dp_dma_data[2:0];

  // The credit avail flags and the selection outputs of single-target dispatchers are not
  // needed.
  wire jb_unused;
  assign jb_unused = ^{bc_avail, dp_unused_sel, dp_unused_sel_rd, dp_unused_sel_dma};

endmodule
