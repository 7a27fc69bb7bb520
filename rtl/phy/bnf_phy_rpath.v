// bnf_phy_rpath: read path of the PHY adapter, read FIFO to slot or sequencer (specification:
// "PHY adapter").
//
// Function: the read FIFO carries data-out words and SYNC markers in bus order. Each data word
//   belongs to the head read job: for the sequencer it is pulsed on ph_st_*; for a slot it is
//   de-randomized (cfg_rand_en), packed into a W-bit word and written to the slot (ph_wr_*).
//   After the buffer has accepted a codeword's last word, the codeword is reported on ph_cw_*
//   (two-entry FIFO) with its ones count (bnf_rlt_ones on the raw words before the
//   de-randomizer, a two-entry count FIFO beside the report FIFO). A marker is taken only when no slot write or codeword report is pending,
//   then pulsed on ph_sync_*: a SYNC after a data-out means every codeword before it has been
//   handed over.
// Latency: one read-FIFO entry per cycle, one bubble per slot codeword for the PRBS load.
// Handshakes: rf, rj, ph_wr and ph_cw are valid/ready (ph_wr an output register, ph_cw a FIFO
//   head); ph_st and ph_sync are registered pulses.
`include "bnf_assert.vh"

module bnf_phy_rpath #(
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer BUF_SLOTS   = 128,
    parameter integer AXI_DW      = 128,
    parameter integer Z_MAX       = 128,
    parameter integer BC_MAX      = 144
) (
    // clock and reset
    input  wire                                                      clk,
    input  wire                                                      rst_n,
    // read FIFO {marker, ce, word}
    input  wire                                                      rf_valid,
    output wire                                                      rf_ready,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)+16:0] rf_data,
    // read jobs, one per data-out micro-op
    input  wire                                                      rj_valid,
    output wire                                                      rj_ready,
    input  wire                                                      rj_sink,
    input  wire [                             $clog2(BUF_SLOTS)-1:0] rj_slot,
    input  wire [                              $clog2(NUM_TAGS)-1:0] rj_tag,
    input  wire [                                               2:0] rj_cw,
    input  wire [                                              19:0] rj_row,
    input  wire [                                               1:0] rj_code,
    input  wire [                             $clog2(BUF_SLOTS)-1:0] rj_rctx,
    input  wire                                                      rj_rctx_vld,
    input  wire                                                      rj_sweep,
    input  wire [ ((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] rj_ce,
    input  wire [                                              15:0] rj_nwords,
    // sequencer returns
    output wire                                                      ph_st_valid,
    output wire [                                              15:0] ph_st_data,
    output wire                                                      ph_sync_valid,
    output wire [ ((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] ph_sync_ce,
    // buffer write
    output wire                                                      ph_wr_valid,
    input  wire                                                      ph_wr_ready,
    output wire [                             $clog2(BUF_SLOTS)-1:0] ph_wr_slot,
    output wire [               $clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ph_wr_word,
    output wire [                                        AXI_DW-1:0] ph_wr_data,
    // codeword arrived
    output wire                                                      ph_cw_valid,
    input  wire                                                      ph_cw_ready,
    output wire [                              $clog2(NUM_TAGS)-1:0] ph_cw_tag,
    output wire [                             $clog2(BUF_SLOTS)-1:0] ph_cw_slot,
    output wire [                                               2:0] ph_cw_cw,
    output wire [                                               1:0] ph_cw_code,
    output wire [                             $clog2(BUF_SLOTS)-1:0] ph_cw_rctx,
    output wire                                                      ph_cw_rctx_vld,
    output wire                                                      ph_cw_sweep,
    output wire [                                              19:0] ph_cw_row,
    output wire [ ((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] ph_cw_ce,
    output wire [                    $clog2(BC_MAX * Z_MAX + 1)-1:0] ph_cw_ones,
    // configuration
    input  wire                                                      cfg_rand_en,
    input  wire [                                              22:0] cfg_rand_seed,
    // one data word left the read FIFO
    output wire                                                      rp_word
);

  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer W = AXI_DW;
  localparam integer NSUB = W / 16;
  localparam integer SUB_W = (NSUB > 1) ? $clog2(NSUB) : 1;
  localparam integer WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam [SUB_W-1:0] SUB_LAST = NSUB[SUB_W-1:0] - 1'b1;
  // codeword report: tag, slot, cw, code, rctx, rctx_vld, sweep, row, ce
  localparam integer CWQ_W = TAG_W + SLOT_W + 3 + 2 + SLOT_W + 1 + 1 + 20 + CE_W;
  // ones count of a codeword (the Read-level tracking page, CNT_W)
  localparam integer CNT_W = $clog2(BC_MAX * Z_MAX + 1);

  `BNF_ELAB_CHECK(g_chk_w, (W % 16) == 0 && NSUB >= 2 && (1 << SUB_W) == NSUB)

  // ---------------------------------------------------------------- state
  reg                rp_act_q;  // PRBS loaded for the head slot job
  reg  [       15:0] rp_cnt_q;  // words taken of the head job
  reg  [  SUB_W-1:0] gb_sub_q;
  reg  [     W-17:0] gb_data_q;  // words 0 .. NSUB-2 of the buffer word being packed
  reg  [ WORD_W-1:0] gb_word_q;  // buffer word index within the codeword
  reg                wr_vld_q;
  reg                wr_last_q;
  reg  [ SLOT_W-1:0] wr_slot_q;
  reg  [ WORD_W-1:0] wr_word_q;
  reg  [      W-1:0] wr_data_q;
  reg  [  CWQ_W-1:0] wr_cw_q;  // the codeword's report, sent after its last word
  reg                st_vld_q;
  reg  [       15:0] st_data_q;
  reg                sy_vld_q;
  reg  [   CE_W-1:0] sy_ce_q;

  wire               rf_marker;
  wire [   CE_W-1:0] rf_ce;
  wire [       15:0] rf_word;
  wire [       15:0] pr_out;
  wire [       15:0] rp_word_clr;
  wire               rp_start;
  wire               rp_job_last;
  wire               rp_full_word;
  wire               rp_wr_free;
  wire               rp_take_st;
  wire               rp_take_slot;
  wire               rp_take_marker;
  wire               cwq_wr_ready;
  wire               cwq_push;
  wire [  CWQ_W-1:0] cwq_rd_data;
  wire [$clog2(2):0] cwq_count;
  wire               cwq_valid;
  wire               on_cnt_valid;
  wire [  CNT_W-1:0] on_cnt;
  wire               cnq_wr_ready;
  wire               cnq_valid;
  wire [$clog2(2):0] cnq_count;

  assign {rf_marker, rf_ce, rf_word} = rf_data;

  // ---------------------------------------------------------------- take decisions
  assign rp_job_last = (rp_cnt_q + 16'd1 == rj_nwords);
  assign rp_full_word = (gb_sub_q == SUB_LAST);
  // The write register frees when empty or accepted this cycle.
  assign rp_wr_free = !wr_vld_q || ph_wr_ready;

  assign rp_start = rf_valid && !rf_marker && rj_valid && !rj_sink && !rp_act_q;
  assign rp_take_st = rf_valid && !rf_marker && rj_valid && rj_sink;
  // A word that completes a buffer word needs the write register; the codeword's last word
  // also needs room for its report.
  assign rp_take_slot = rf_valid && !rf_marker && rj_valid && !rj_sink && rp_act_q &&
                        (!rp_full_word || rp_wr_free) &&
                        (!rp_job_last || (cwq_count == 2'd0));
  // A marker waits for every earlier codeword to be written and reported.
  assign rp_take_marker = rf_valid && rf_marker && !wr_vld_q && (cwq_count == 2'd0) && !rp_act_q;

  assign rf_ready = rp_take_st || rp_take_slot || rp_take_marker;
  assign rj_ready = (rp_take_st || rp_take_slot) && rp_job_last;
  assign rp_word = rp_take_st || rp_take_slot;

  // ---------------------------------------------------------------- job progress
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_act_q  <= 1'b0;
      rp_cnt_q  <= 16'd0;
      gb_sub_q  <= {SUB_W{1'b0}};
      gb_word_q <= {WORD_W{1'b0}};
    end else begin
      if (rp_start) begin
        rp_act_q  <= 1'b1;
        gb_sub_q  <= {SUB_W{1'b0}};
        gb_word_q <= {WORD_W{1'b0}};
      end else if (rp_take_slot && rp_job_last) begin
        rp_act_q <= 1'b0;
      end
      if ((rp_take_st || rp_take_slot) && rp_job_last) begin
        rp_cnt_q <= 16'd0;
      end else if (rp_take_st || rp_take_slot) begin
        rp_cnt_q <= rp_cnt_q + 16'd1;
      end
      if (rp_take_slot) begin
        gb_sub_q <= gb_sub_q + 1'b1;
        if (rp_full_word) begin
          gb_word_q <= gb_word_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- de-randomizer, gearbox
  bnf_prbs #(
      .W(16)
  ) u_prbs (
      .clk  (clk),
      .rst_n(rst_n),
      .load (rp_start),
      .seed (cfg_rand_seed ^ {rj_row, rj_cw}),
      .en   (rp_take_slot),
      .out  (pr_out)
  );

  assign rp_word_clr = cfg_rand_en ? (rf_word ^ pr_out) : rf_word;

  always @(posedge clk) begin
    if (rp_take_slot && !rp_full_word) begin
      gb_data_q[gb_sub_q*16+:16] <= rp_word_clr;
    end
  end

  // ---------------------------------------------------------------- slot write register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_vld_q  <= 1'b0;
      wr_last_q <= 1'b0;
    end else if (rp_take_slot && rp_full_word) begin
      wr_vld_q  <= 1'b1;
      wr_last_q <= rp_job_last;
    end else if (ph_wr_ready) begin
      wr_vld_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rp_take_slot && rp_full_word) begin
      wr_slot_q <= rj_slot;
      wr_word_q <= gb_word_q;
      wr_data_q <= {rp_word_clr, gb_data_q[W-17:0]};
      wr_cw_q   <= {rj_tag, rj_slot, rj_cw, rj_code, rj_rctx, rj_rctx_vld, rj_sweep, rj_row, rj_ce};
    end
  end

  assign ph_wr_valid = wr_vld_q;
  assign ph_wr_slot = wr_slot_q;
  assign ph_wr_word = wr_word_q;
  assign ph_wr_data = wr_data_q;

  // ---------------------------------------------------------------- codeword reports
  assign cwq_push = wr_vld_q && ph_wr_ready && wr_last_q;

  bnf_fifo_sync #(
      .WIDTH(CWQ_W),
      .DEPTH(2)
  ) u_cw_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(cwq_push),
      .wr_ready(cwq_wr_ready),
      .wr_data (wr_cw_q),
      .rd_valid(cwq_valid),
      .rd_ready(ph_cw_ready && cnq_valid),
      .rd_data (cwq_rd_data),
      .count   (cwq_count)
  );

  // ---------------------------------------------------------------- ones count
  // Raw words of a slot data-out, before the de-randomizer: the count of the bits as the die
  // returned them. The count of a codeword is pushed 4 cycles after its last word; a codeword's
  // last word is taken only when the report FIFO is empty, and a report leaves only with its
  // count, so the count FIFO holds at most one entry and the two stay in step.
  bnf_rlt_ones #(
      .CNT_W(CNT_W)
  ) u_ones (
      .clk         (clk),
      .rst_n       (rst_n),
      .on_in_valid (rp_take_slot),
      .on_in_data  (rf_word),
      .on_in_last  (rp_job_last),
      .on_cnt_valid(on_cnt_valid),
      .on_cnt      (on_cnt)
  );

  bnf_fifo_sync #(
      .WIDTH(CNT_W),
      .DEPTH(2)
  ) u_cnt_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(on_cnt_valid),
      .wr_ready(cnq_wr_ready),
      .wr_data (on_cnt),
      .rd_valid(cnq_valid),
      .rd_ready(ph_cw_ready && cwq_valid),
      .rd_data (ph_cw_ones),
      .count   (cnq_count)
  );

  assign ph_cw_valid = cwq_valid && cnq_valid;

  assign {ph_cw_tag,
          ph_cw_slot,
          ph_cw_cw,
          ph_cw_code,
          ph_cw_rctx,
          ph_cw_rctx_vld,
          ph_cw_sweep,
          ph_cw_row,
          ph_cw_ce} = cwq_rd_data;

  // ---------------------------------------------------------------- sequencer pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_vld_q <= 1'b0;
      sy_vld_q <= 1'b0;
    end else begin
      st_vld_q <= rp_take_st;
      sy_vld_q <= rp_take_marker;
    end
  end

  always @(posedge clk) begin
    if (rp_take_st) begin
      st_data_q <= rf_word;
    end
    if (rp_take_marker) begin
      sy_ce_q <= rf_ce;
    end
  end

  assign ph_st_valid   = st_vld_q;
  assign ph_st_data    = st_data_q;
  assign ph_sync_valid = sy_vld_q;
  assign ph_sync_ce    = sy_ce_q;

  // Not needed: the report FIFO's write ready (a report is pushed only into an empty FIFO).
  // Not needed: the FIFOs' write readies (each is pushed only with room, see above) and the
  // count FIFO's level.
  wire unused_ok = &{1'b0, cwq_wr_ready, cnq_wr_ready, cnq_count};

endmodule
