// bnf_qm_disp: dispatch of valid commands to the die scheduler and of program staging jobs
//   to the DMA.
//
// Function: a command pushed by the intake goes to the command queue and, for a program, its
//   staging job to the staging queue. Both leave in tag allocation order. The staging queue
//   holds tags (NUM_TAGS entries) and the jobs' fields sit in a RAM indexed by tag: every queued
//   program holds its tag until its staging has settled, so the queue has room for every push
//   and a program whose host data is late never holds back the intake. dp_stg_full tells the
//   intake that H2S_WINDOW jobs wait for the DMA (queue and head): it then takes no further
//   program, only other descriptors, so that programs reach the scheduler at most a window
//   ahead of their staging. The command queue feeds
//   the qm_cmd_* output register. A non-program command whose tag was aborted before it was
//   offered to the scheduler is not sent: it is handed to the piece tracker as a forced
//   completion (fc_*), which completes it with ABORTED. A program is always sent, since its
//   staging job may already be with the DMA and the scheduler must see the staging result.
// Latency: a command pushed in cycle t is offered on qm_cmd_* from cycle t+2; a staging job on
//   qm_h2s_* from cycle t+2 (tag queue, then the RAM read).
// Handshakes: dp_* valid/ready (ready is the command queue's room); qm_cmd_* from a register;
//   qm_h2s_* from the staging head register and the RAM's read data, held until ready; fc_*
//   valid/ready.
`include "bnf_assert.vh"

module bnf_qm_disp #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer AXI_AW      = 48
) (
    // clock and reset
    input  wire                                  clk,
    input  wire                                  rst_n,
    // push from the intake
    input  wire                                  dp_valid,
    output wire                                  dp_ready,
    output wire                                  dp_stg_full,
    input  wire [          $clog2(NUM_TAGS)-1:0] dp_tag,
    input  wire [                           1:0] dp_ring,
    input  wire [                           3:0] dp_kind,
    input  wire                                  dp_is_prog,
    input  wire [$clog2(NUM_CH*DIES_PER_CH)-1:0] dp_die,
    input  wire [                          19:0] dp_row,
    input  wire [                           2:0] dp_cw_start,
    input  wire [                           3:0] dp_cw_cnt,
    input  wire [                           1:0] dp_code,
    input  wire [                           7:0] dp_faddr,
    input  wire [                          31:0] dp_fdata,
    input  wire                                  dp_nopair,
    input  wire                                  dp_nocache,
    input  wire [                          10:0] dp_xor,
    input  wire [                    AXI_AW-1:0] dp_daddr,
    input  wire [                    AXI_AW-1:0] dp_maddr,
    // abort marks
    input  wire [                  NUM_TAGS-1:0] ab_aborted,
    // forced completion of a dropped command
    output wire                                  fc_valid,
    input  wire                                  fc_ready,
    output wire [          $clog2(NUM_TAGS)-1:0] fc_tag,
    // command to the die scheduler
    output reg                                   qm_cmd_valid,
    input  wire                                  qm_cmd_ready,
    output reg  [          $clog2(NUM_TAGS)-1:0] qm_cmd_tag,
    output reg  [                           1:0] qm_cmd_ring,
    output reg  [                           3:0] qm_cmd_kind,
    output reg  [$clog2(NUM_CH*DIES_PER_CH)-1:0] qm_cmd_die,
    output reg  [                          19:0] qm_cmd_row,
    output reg  [                           2:0] qm_cmd_cw_start,
    output reg  [                           3:0] qm_cmd_cw_cnt,
    output reg  [                           1:0] qm_cmd_code,
    output reg  [                           7:0] qm_cmd_faddr,
    output reg  [                          31:0] qm_cmd_fdata,
    output reg                                   qm_cmd_nopair,
    output reg                                   qm_cmd_nocache,
    // program staging job to the DMA
    output wire                                  qm_h2s_valid,
    input  wire                                  qm_h2s_ready,
    output wire [          $clog2(NUM_TAGS)-1:0] qm_h2s_tag,
    output wire [                    AXI_AW-1:0] qm_h2s_daddr,
    output wire [                    AXI_AW-1:0] qm_h2s_maddr,
    output wire [                           3:0] qm_h2s_cw_cnt,
    output wire [                           1:0] qm_h2s_code,
    output wire [                           1:0] qm_h2s_xmode,
    output wire [                           3:0] qm_h2s_xctx,
    output wire [                           4:0] qm_h2s_xcnt
);

  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DIE_W = $clog2(NUM_CH * DIES_PER_CH);
  localparam integer CMD_DEPTH = 2;
  // Staging jobs waiting for the DMA (queue and head) from which the intake takes no program.
  localparam integer H2S_WINDOW = (NUM_TAGS < 8) ? NUM_TAGS : 8;
  localparam integer H2S_WIN_M1_I = H2S_WINDOW - 1;
  localparam [TAG_W:0] H2S_WIN = H2S_WINDOW[TAG_W:0];
  localparam [TAG_W:0] H2S_WIN_M1 = H2S_WIN_M1_I[TAG_W:0];
  localparam integer CMD_PW = TAG_W + 2 + 4 + 1 + DIE_W + 20 + 3 + 4 + 2 + 8 + 32 + 2;
  // Staging job fields: data and metadata addresses, cw_cnt, code, XOR mode, context, count.
  localparam integer H2S_FW = 2 * AXI_AW + 4 + 2 + 11;

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && (1 << TAG_W) == NUM_TAGS)
  `BNF_ELAB_CHECK(g_chk_dies, NUM_CH * DIES_PER_CH >= 2)

  wire                       dq_cmd_wr_ready;
  wire                       dq_cmd_rd_valid;
  wire                       dq_cmd_rd_ready;
  wire [         CMD_PW-1:0] dq_cmd_rd_data;
  wire                       dq_push;
  wire                       dq_h2s_push;
  // The tag queue never refuses a push (checker): one entry per tag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       dq_h2s_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       dq_h2s_rd_valid;
  wire                       dq_h2s_pop;
  wire [          TAG_W-1:0] dq_h2s_rd_tag;
  wire [         H2S_FW-1:0] dq_h2s_fields;
  reg                        sh_valid_q;
  reg  [          TAG_W-1:0] sh_tag_q;

  // The command queue's occupancy is not needed: its handshakes carry full and empty.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(CMD_DEPTH):0] dq_cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            TAG_W:0] dq_h2s_count;

  assign dp_ready    = dq_cmd_wr_ready;
  assign dq_push     = dp_valid && dp_ready;
  assign dq_h2s_push = dq_push && dp_is_prog;

  bnf_fifo_sync #(
      .WIDTH(CMD_PW),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_q (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(dq_push),
      .wr_ready(dq_cmd_wr_ready),
      .wr_data({
        dp_tag,
        dp_ring,
        dp_kind,
        dp_is_prog,
        dp_die,
        dp_row,
        dp_cw_start,
        dp_cw_cnt,
        dp_code,
        dp_faddr,
        dp_fdata,
        dp_nopair,
        dp_nocache
      }),
      .rd_valid(dq_cmd_rd_valid),
      .rd_ready(dq_cmd_rd_ready),
      .rd_data(dq_cmd_rd_data),
      .count(dq_cmd_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Staging queue: program tags in allocation order, the job fields by tag
  // ---------------------------------------------------------------------------------------------
  bnf_fifo_sync #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_h2s_q (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(dq_h2s_push),
      .wr_ready(dq_h2s_wr_ready),
      .wr_data (dp_tag),
      .rd_valid(dq_h2s_rd_valid),
      .rd_ready(dq_h2s_pop),
      .rd_data (dq_h2s_rd_tag),
      .count   (dq_h2s_count)
  );

  // A tag is read from the RAM at the earliest in the cycle after its write (the tag reaches the
  // queue head one cycle after its push), and is not written again before its job has left:
  // the RAM's ports never meet on one address.
  bnf_ram_2p #(
      .WIDTH(H2S_FW),
      .DEPTH(NUM_TAGS)
  ) u_h2s_fields (
      .clk    (clk),
      .wr_en  (dq_h2s_push),
      .wr_addr(dp_tag),
      .wr_data({dp_daddr, dp_maddr, dp_cw_cnt, dp_code, dp_xor}),
      .rd_en  (dq_h2s_pop),
      .rd_addr(dq_h2s_rd_tag),
      .rd_data(dq_h2s_fields)
  );

  // Staging head: the popped tag, its fields on the RAM's read data (held until the next read,
  // which is the next pop: only once the job has been taken or the head is empty).
  assign dq_h2s_pop = dq_h2s_rd_valid && (!sh_valid_q || qm_h2s_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_valid_q <= 1'b0;
    end else if (dq_h2s_pop) begin
      sh_valid_q <= 1'b1;
    end else if (qm_h2s_ready) begin
      sh_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dq_h2s_pop) begin
      sh_tag_q <= dq_h2s_rd_tag;
    end
  end

  // Staging window: jobs in the tag queue plus the head, from registers only. The intake grants
  // at least one cycle after its last push, when the queue's count already holds that push, so
  // a program is never granted while the window is full.
  assign dp_stg_full = (dq_h2s_count >= H2S_WIN) || (sh_valid_q && (dq_h2s_count == H2S_WIN_M1));

  assign qm_h2s_valid  = sh_valid_q;
  assign qm_h2s_tag    = sh_tag_q;
  assign qm_h2s_daddr  = dq_h2s_fields[17+AXI_AW+:AXI_AW];
  assign qm_h2s_maddr  = dq_h2s_fields[17+:AXI_AW];
  assign qm_h2s_cw_cnt = dq_h2s_fields[16:13];
  assign qm_h2s_code   = dq_h2s_fields[12:11];
  assign qm_h2s_xmode  = dq_h2s_fields[10:9];
  assign qm_h2s_xctx   = dq_h2s_fields[8:5];
  assign qm_h2s_xcnt   = dq_h2s_fields[4:0];

  // Command queue head fields.
  wire [TAG_W-1:0] hd_tag;
  wire             hd_is_prog;
  wire             hd_abort;
  wire             hd_drop;
  wire             hd_load;

  assign hd_tag          = dq_cmd_rd_data[CMD_PW-1-:TAG_W];
  assign hd_is_prog      = dq_cmd_rd_data[CMD_PW-TAG_W-7];
  assign hd_abort        = ab_aborted[hd_tag] && !hd_is_prog;
  // Drop only a command not yet offered: the output register is empty when it is dropped.
  assign hd_drop         = dq_cmd_rd_valid && hd_abort && !qm_cmd_valid;
  assign hd_load         = dq_cmd_rd_valid && !hd_abort && (!qm_cmd_valid || qm_cmd_ready);

  assign fc_valid        = hd_drop;
  assign fc_tag          = hd_tag;
  assign dq_cmd_rd_ready = hd_load || (hd_drop && fc_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_cmd_valid <= 1'b0;
    end else if (hd_load) begin
      qm_cmd_valid <= 1'b1;
    end else if (qm_cmd_ready) begin
      qm_cmd_valid <= 1'b0;
    end
  end

  // The program flag of the head is not sent: the kind carries it.
  always @(posedge clk) begin
    if (hd_load) begin
      {qm_cmd_tag, qm_cmd_ring, qm_cmd_kind} <= dq_cmd_rd_data[CMD_PW-1-:TAG_W+6];
      {qm_cmd_die,
       qm_cmd_row,
       qm_cmd_cw_start,
       qm_cmd_cw_cnt,
       qm_cmd_code,
       qm_cmd_faddr,
       qm_cmd_fdata,
       qm_cmd_nopair,
       qm_cmd_nocache} <= dq_cmd_rd_data[CMD_PW-TAG_W-8:0];
    end
  end

endmodule
