// bnf_phy_core: core-clock side of the PHY adapter (specification: "PHY adapter").
//
// Function: micro-op intake (every micro-op to the micro-op FIFO; a data-in of a codeword also
//   queues a write job, every data-out a read job), the write path (bnf_phy_wpath), the read
//   path (bnf_phy_rpath), the buffer free port (program slots first, then the sequencer's
//   releases) and the data-word performance pulse.
// Handshakes: cs_uop_ready when the micro-op FIFO and both job FIFOs have room; ph_free is an
//   output register; the rest as in the submodules.
// Latency: a micro-op accepted in cycle t is in the micro-op FIFO at t+1.
`include "bnf_assert.vh"

module bnf_phy_core #(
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
    // micro-ops from the sequencer
    input  wire                                                      cs_uop_valid,
    output wire                                                      cs_uop_ready,
    input  wire [                                               2:0] cs_uop_type,
    input  wire [ ((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] cs_uop_ce,
    input  wire [                                              15:0] cs_uop_arg,
    input  wire                                                      cs_uop_sink,
    input  wire [                             $clog2(BUF_SLOTS)-1:0] cs_uop_slot,
    input  wire [                              $clog2(NUM_TAGS)-1:0] cs_uop_tag,
    input  wire [                                               2:0] cs_uop_cw,
    input  wire [                                              19:0] cs_uop_row,
    input  wire [                                               1:0] cs_uop_code,
    input  wire [                             $clog2(BUF_SLOTS)-1:0] cs_uop_rctx,
    input  wire                                                      cs_uop_rctx_vld,
    input  wire                                                      cs_uop_sweep,
    // slot releases from the sequencer
    input  wire                                                      cs_free_valid,
    output wire                                                      cs_free_ready,
    input  wire [                             $clog2(BUF_SLOTS)-1:0] cs_free_slot,
    // micro-op FIFO write side {type, ce, arg, sink}
    output wire                                                      uf_valid,
    input  wire                                                      uf_ready,
    output wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)+19:0] uf_data,
    // write data FIFO write side
    output wire                                                      wf_valid,
    input  wire                                                      wf_ready,
    output wire [                                              15:0] wf_data,
    // read FIFO read side {marker, ce, word}
    input  wire                                                      rf_valid,
    output wire                                                      rf_ready,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)+16:0] rf_data,
    // sequencer returns
    output wire                                                      ph_st_valid,
    output wire [                                              15:0] ph_st_data,
    output wire                                                      ph_sync_valid,
    output wire [ ((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] ph_sync_ce,
    output wire                                                      ph_crc_valid,
    output wire                                                      ph_crc_ok,
    output wire                                                      ph_perf_word,
    // buffer agent port
    output wire                                                      ph_rreq_valid,
    input  wire                                                      ph_rreq_ready,
    output wire [                             $clog2(BUF_SLOTS)-1:0] ph_rreq_slot,
    output wire [               $clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ph_rreq_word,
    output wire [               $clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ph_rreq_len,
    input  wire                                                      ph_rdat_valid,
    output wire                                                      ph_rdat_ready,
    input  wire [                                        AXI_DW-1:0] ph_rdat_data,
    input  wire                                                      ph_rdat_last,
    output wire                                                      ph_wr_valid,
    input  wire                                                      ph_wr_ready,
    output wire [                             $clog2(BUF_SLOTS)-1:0] ph_wr_slot,
    output wire [               $clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ph_wr_word,
    output wire [                                        AXI_DW-1:0] ph_wr_data,
    output wire                                                      ph_free_valid,
    input  wire                                                      ph_free_ready,
    output wire [                             $clog2(BUF_SLOTS)-1:0] ph_free_slot,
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
    input  wire [                                              22:0] cfg_rand_seed
);

  // Shared encodings: this module uses the micro-op types only.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer WJ_W = SLOT_W + 20 + 3 + 16;
  // read job: sink, slot, tag, cw, row, code, rctx, rctx_vld, sweep, ce, nwords
  localparam integer RJ_W = 1 + SLOT_W + TAG_W + 3 + 20 + 2 + SLOT_W + 1 + 1 + CE_W + 16;
  localparam integer WJ_DEPTH = 4;
  localparam integer RJ_DEPTH = 8;

  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 2)

  // ---------------------------------------------------------------- intake
  wire                      in_is_din_slot;
  wire                      in_is_dout;
  wire                      wj_wr_ready;
  wire                      rj_wr_ready;
  wire                      wj_valid;
  wire                      wj_ready;
  wire [          WJ_W-1:0] wj_data;
  wire [        SLOT_W-1:0] wj_slot;
  wire [              19:0] wj_row;
  wire [               2:0] wj_cw;
  wire [              15:0] wj_nwords;
  wire                      rj_valid;
  wire                      rj_ready;
  wire [          RJ_W-1:0] rj_data;
  wire                      rj_sink;
  wire [        SLOT_W-1:0] rj_slot;
  wire [         TAG_W-1:0] rj_tag;
  wire [               2:0] rj_cw;
  wire [              19:0] rj_row;
  wire [               1:0] rj_code;
  wire [        SLOT_W-1:0] rj_rctx;
  wire                      rj_rctx_vld;
  wire                      rj_sweep;
  wire [          CE_W-1:0] rj_ce;
  wire [              15:0] rj_nwords;
  wire [$clog2(WJ_DEPTH):0] wj_count;
  wire [$clog2(RJ_DEPTH):0] rj_count;

  // ---------------------------------------------------------------- free port, perf
  wire                      wp_free_valid;
  wire                      wp_free_ready;
  wire [        SLOT_W-1:0] wp_free_slot;
  reg                       pf_vld_q;
  reg  [        SLOT_W-1:0] pf_slot_q;
  wire                      pf_load;
  wire                      pf_from_wp;
  wire                      wp_word;
  wire                      rp_word;
  reg  [               2:0] pc_pend_q;
  reg                       pc_pulse_q;
  wire [               2:0] pc_sum;
  wire                      pc_byte;

  // ================================================================ intake
  assign in_is_din_slot = (cs_uop_type == UOP_DIN) && !cs_uop_sink;
  assign in_is_dout     = (cs_uop_type == UOP_DOUT);
  // A micro-op goes to the micro-op FIFO and, for data micro-ops, to one job FIFO in the same
  // cycle; each FIFO's write valid depends only on the other FIFOs' room, never on its own.
  assign cs_uop_ready   = uf_ready && wj_wr_ready && rj_wr_ready;

  assign uf_valid       = cs_uop_valid && wj_wr_ready && rj_wr_ready;
  assign uf_data        = {cs_uop_type, cs_uop_ce, cs_uop_arg, cs_uop_sink};

  bnf_fifo_sync #(
      .WIDTH(WJ_W),
      .DEPTH(WJ_DEPTH)
  ) u_wj_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(cs_uop_valid && in_is_din_slot && uf_ready && rj_wr_ready),
      .wr_ready(wj_wr_ready),
      .wr_data ({cs_uop_slot, cs_uop_row, cs_uop_cw, cs_uop_arg}),
      .rd_valid(wj_valid),
      .rd_ready(wj_ready),
      .rd_data (wj_data),
      .count   (wj_count)
  );

  assign {wj_slot, wj_row, wj_cw, wj_nwords} = wj_data;

  bnf_fifo_sync #(
      .WIDTH(RJ_W),
      .DEPTH(RJ_DEPTH)
  ) u_rj_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(cs_uop_valid && in_is_dout && uf_ready && wj_wr_ready),
      .wr_ready(rj_wr_ready),
      .wr_data({
        cs_uop_sink,
        cs_uop_slot,
        cs_uop_tag,
        cs_uop_cw,
        cs_uop_row,
        cs_uop_code,
        cs_uop_rctx,
        cs_uop_rctx_vld,
        cs_uop_sweep,
        cs_uop_ce,
        cs_uop_arg
      }),
      .rd_valid(rj_valid),
      .rd_ready(rj_ready),
      .rd_data(rj_data),
      .count(rj_count)
  );

  assign {rj_sink,
          rj_slot,
          rj_tag,
          rj_cw,
          rj_row,
          rj_code,
          rj_rctx,
          rj_rctx_vld,
          rj_sweep,
          rj_ce,
          rj_nwords} = rj_data;

  // ================================================================ paths
  bnf_phy_wpath #(
      .BUF_SLOTS(BUF_SLOTS),
      .AXI_DW   (AXI_DW),
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX)
  ) u_wpath (
      .clk          (clk),
      .rst_n        (rst_n),
      .wj_valid     (wj_valid),
      .wj_ready     (wj_ready),
      .wj_slot      (wj_slot),
      .wj_row       (wj_row),
      .wj_cw        (wj_cw),
      .wj_nwords    (wj_nwords),
      .ph_rreq_valid(ph_rreq_valid),
      .ph_rreq_ready(ph_rreq_ready),
      .ph_rreq_slot (ph_rreq_slot),
      .ph_rreq_word (ph_rreq_word),
      .ph_rreq_len  (ph_rreq_len),
      .ph_rdat_valid(ph_rdat_valid),
      .ph_rdat_ready(ph_rdat_ready),
      .ph_rdat_data (ph_rdat_data),
      .ph_rdat_last (ph_rdat_last),
      .wf_valid     (wf_valid),
      .wf_ready     (wf_ready),
      .wf_data      (wf_data),
      .ph_crc_valid (ph_crc_valid),
      .ph_crc_ok    (ph_crc_ok),
      .wp_free_valid(wp_free_valid),
      .wp_free_ready(wp_free_ready),
      .wp_free_slot (wp_free_slot),
      .cfg_rand_en  (cfg_rand_en),
      .cfg_rand_seed(cfg_rand_seed),
      .wp_word      (wp_word)
  );

  bnf_phy_rpath #(
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .BUF_SLOTS  (BUF_SLOTS),
      .AXI_DW     (AXI_DW),
      .Z_MAX      (Z_MAX),
      .BC_MAX     (BC_MAX)
  ) u_rpath (
      .clk           (clk),
      .rst_n         (rst_n),
      .rf_valid      (rf_valid),
      .rf_ready      (rf_ready),
      .rf_data       (rf_data),
      .rj_valid      (rj_valid),
      .rj_ready      (rj_ready),
      .rj_sink       (rj_sink),
      .rj_slot       (rj_slot),
      .rj_tag        (rj_tag),
      .rj_cw         (rj_cw),
      .rj_row        (rj_row),
      .rj_code       (rj_code),
      .rj_rctx       (rj_rctx),
      .rj_rctx_vld   (rj_rctx_vld),
      .rj_sweep      (rj_sweep),
      .rj_ce         (rj_ce),
      .rj_nwords     (rj_nwords),
      .ph_st_valid   (ph_st_valid),
      .ph_st_data    (ph_st_data),
      .ph_sync_valid (ph_sync_valid),
      .ph_sync_ce    (ph_sync_ce),
      .ph_wr_valid   (ph_wr_valid),
      .ph_wr_ready   (ph_wr_ready),
      .ph_wr_slot    (ph_wr_slot),
      .ph_wr_word    (ph_wr_word),
      .ph_wr_data    (ph_wr_data),
      .ph_cw_valid   (ph_cw_valid),
      .ph_cw_ready   (ph_cw_ready),
      .ph_cw_tag     (ph_cw_tag),
      .ph_cw_slot    (ph_cw_slot),
      .ph_cw_cw      (ph_cw_cw),
      .ph_cw_code    (ph_cw_code),
      .ph_cw_rctx    (ph_cw_rctx),
      .ph_cw_rctx_vld(ph_cw_rctx_vld),
      .ph_cw_sweep   (ph_cw_sweep),
      .ph_cw_row     (ph_cw_row),
      .ph_cw_ce      (ph_cw_ce),
      .ph_cw_ones    (ph_cw_ones),
      .cfg_rand_en   (cfg_rand_en),
      .cfg_rand_seed (cfg_rand_seed),
      .rp_word       (rp_word)
  );

  // ================================================================ free port
  // Program slots first; the sequencer's releases are rare (a soft read cut short).
  assign pf_load       = !pf_vld_q || ph_free_ready;
  assign pf_from_wp    = wp_free_valid;
  assign wp_free_ready = pf_load && wp_free_valid;
  assign cs_free_ready = pf_load && !wp_free_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_vld_q <= 1'b0;
    end else if (pf_load) begin
      pf_vld_q <= wp_free_valid || cs_free_valid;
    end
  end

  always @(posedge clk) begin
    if (pf_load && (wp_free_valid || cs_free_valid)) begin
      pf_slot_q <= pf_from_wp ? wp_free_slot : cs_free_slot;
    end
  end

  assign ph_free_valid = pf_vld_q;
  assign ph_free_slot = pf_slot_q;

  // ================================================================ data-word pulses
  // Both paths (and a feature byte) can move a word in one cycle; the extra ones are carried
  // and pulsed later (the PHY moves at most one word per PHY cycle, so the carry drains).
  // A sequencer data-in (a feature byte) is one PHY data cycle too.
  assign pc_byte = cs_uop_valid && cs_uop_ready && (cs_uop_type == UOP_DIN) && cs_uop_sink;
  assign pc_sum = pc_pend_q + {2'b00, wp_word} + {2'b00, rp_word} + {2'b00, pc_byte};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_pend_q  <= 3'd0;
      pc_pulse_q <= 1'b0;
    end else begin
      pc_pulse_q <= (pc_sum != 3'd0);
      pc_pend_q  <= (pc_sum != 3'd0) ? pc_sum - 3'd1 : 3'd0;
    end
  end

  assign ph_perf_word = pc_pulse_q;

  // Not needed: the job FIFO counts (their ready flags give the room).
  wire unused_ok = &{1'b0, wj_count, rj_count};

endmodule
