// bnf_phy_adapter: PHY adapter of one channel (specification: "PHY adapter").
//
// Function: the core side (bnf_phy_core: micro-op intake, write path with CRC-32 check and
//   randomizer, read path into slots, buffer agent port, codeword reports) and the PHY side
//   (bnf_phy_engine: the bus engine on phy_clk) joined by three asynchronous FIFOs: micro-ops
//   core to PHY, write data core to PHY, read data and SYNC markers PHY to core. phy_rb_n is
//   synchronized into the core clock; the engine's pause pulses cross by bnf_sync_pulse.
// Resets: rst_n is the core reset (already synchronized); phy_rst_n is synchronized here to
//   phy_clk. Both must be asserted together, as the asynchronous FIFOs require.
// Latency: see the submodules; a FIFO crossing adds SYNC_STAGES + 1 cycles of the reading
//   clock.
`include "bnf_assert.vh"

module bnf_phy_adapter #(
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer BUF_SLOTS   = 128,
    parameter integer AXI_DW      = 128,
    parameter integer Z_MAX       = 128,
    parameter integer BC_MAX      = 144
) (
    // core clock, reset, scan
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    input  wire                                                     test_mode,
    // PHY clock and raw reset
    input  wire                                                     phy_clk,
    input  wire                                                     phy_rst_n,
    // PHY interface
    output wire                                                     phy_cle,
    output wire                                                     phy_ale,
    output wire                                                     phy_wen,
    output wire                                                     phy_ren,
    output wire [                                             15:0] phy_dout,
    input  wire [                                             15:0] phy_din,
    input  wire                                                     phy_din_valid,
    output wire [                                  DIES_PER_CH-1:0] phy_ce_n,
    input  wire [                                  DIES_PER_CH-1:0] phy_rb_n,
    // micro-ops from the sequencer
    input  wire                                                     cs_uop_valid,
    output wire                                                     cs_uop_ready,
    input  wire [                                              2:0] cs_uop_type,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] cs_uop_ce,
    input  wire [                                             15:0] cs_uop_arg,
    input  wire                                                     cs_uop_sink,
    input  wire [                            $clog2(BUF_SLOTS)-1:0] cs_uop_slot,
    input  wire [                             $clog2(NUM_TAGS)-1:0] cs_uop_tag,
    input  wire [                                              2:0] cs_uop_cw,
    input  wire [                                             19:0] cs_uop_row,
    input  wire [                                              1:0] cs_uop_code,
    input  wire [                            $clog2(BUF_SLOTS)-1:0] cs_uop_rctx,
    input  wire                                                     cs_uop_rctx_vld,
    input  wire                                                     cs_uop_sweep,
    // slot releases from the sequencer
    input  wire                                                     cs_free_valid,
    output wire                                                     cs_free_ready,
    input  wire [                            $clog2(BUF_SLOTS)-1:0] cs_free_slot,
    // returns to the sequencer, performance
    output wire                                                     ph_st_valid,
    output wire [                                             15:0] ph_st_data,
    output wire                                                     ph_sync_valid,
    output wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] ph_sync_ce,
    output wire                                                     ph_crc_valid,
    output wire                                                     ph_crc_ok,
    output wire [                                  DIES_PER_CH-1:0] ph_rb_n,
    output wire                                                     ph_perf_word,
    output wire                                                     ph_pause,
    // buffer agent port
    output wire                                                     ph_rreq_valid,
    input  wire                                                     ph_rreq_ready,
    output wire [                            $clog2(BUF_SLOTS)-1:0] ph_rreq_slot,
    output wire [              $clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ph_rreq_word,
    output wire [              $clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ph_rreq_len,
    input  wire                                                     ph_rdat_valid,
    output wire                                                     ph_rdat_ready,
    input  wire [                                       AXI_DW-1:0] ph_rdat_data,
    input  wire                                                     ph_rdat_last,
    output wire                                                     ph_wr_valid,
    input  wire                                                     ph_wr_ready,
    output wire [                            $clog2(BUF_SLOTS)-1:0] ph_wr_slot,
    output wire [              $clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ph_wr_word,
    output wire [                                       AXI_DW-1:0] ph_wr_data,
    output wire                                                     ph_free_valid,
    input  wire                                                     ph_free_ready,
    output wire [                            $clog2(BUF_SLOTS)-1:0] ph_free_slot,
    // codeword arrived, to the recovery controller
    output wire                                                     ph_cw_valid,
    input  wire                                                     ph_cw_ready,
    output wire [                             $clog2(NUM_TAGS)-1:0] ph_cw_tag,
    output wire [                            $clog2(BUF_SLOTS)-1:0] ph_cw_slot,
    output wire [                                              2:0] ph_cw_cw,
    output wire [                                              1:0] ph_cw_code,
    output wire [                            $clog2(BUF_SLOTS)-1:0] ph_cw_rctx,
    output wire                                                     ph_cw_rctx_vld,
    output wire                                                     ph_cw_sweep,
    output wire [                                             19:0] ph_cw_row,
    output wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] ph_cw_ce,
    output wire [                   $clog2(BC_MAX * Z_MAX + 1)-1:0] ph_cw_ones,
    // configuration
    input  wire                                                     cfg_rand_en,
    input  wire [                                             22:0] cfg_rand_seed
);

  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer UF_W = CE_W + 20;  // type, ce, arg, sink
  localparam integer RF_W = CE_W + 17;  // marker, ce, word
  localparam integer UF_DEPTH = 16;
  localparam integer WF_DEPTH = 16;
  localparam integer RF_DEPTH = 16;
  localparam integer LAND_DEPTH = 16;

  `BNF_ELAB_CHECK(g_chk_dies, DIES_PER_CH >= 1)

  wire                        phy_rst_n_sync;
  wire                        uf_wr_valid;
  wire                        uf_wr_ready;
  wire [            UF_W-1:0] uf_wr_data;
  wire                        uf_rd_valid;
  wire                        uf_rd_ready;
  wire [            UF_W-1:0] uf_rd_data;
  wire [                 2:0] uq_type;
  wire [            CE_W-1:0] uq_ce;
  wire [                15:0] uq_arg;
  wire                        uq_sink;
  wire                        wf_wr_valid;
  wire                        wf_wr_ready;
  wire [                15:0] wf_wr_data;
  wire                        wf_rd_valid;
  wire                        wf_rd_ready;
  wire [                15:0] wf_rd_data;
  wire                        rf_wr_valid;
  wire                        rf_wr_ready;
  wire [            RF_W-1:0] rf_wr_data;
  wire                        rf_rd_valid;
  wire                        rf_rd_ready;
  wire [            RF_W-1:0] rf_rd_data;
  wire                        en_pause;
  wire                        en_exec;
  wire                        en_uop_first;
  wire [$clog2(LAND_DEPTH):0] en_inflight;

  // ---------------------------------------------------------------- PHY-clock reset
  bnf_rst_sync #(
      .STAGES(2)
  ) u_phy_rst_sync (
      .clk      (phy_clk),
      .rst_n_in (phy_rst_n),
      .test_mode(test_mode),
      .rst_n_out(phy_rst_n_sync)
  );

  // ---------------------------------------------------------------- core side
  bnf_phy_core #(
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .BUF_SLOTS  (BUF_SLOTS),
      .AXI_DW     (AXI_DW),
      .Z_MAX      (Z_MAX),
      .BC_MAX     (BC_MAX)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .uf_valid       (uf_wr_valid),
      .uf_ready       (uf_wr_ready),
      .uf_data        (uf_wr_data),
      .wf_valid       (wf_wr_valid),
      .wf_ready       (wf_wr_ready),
      .wf_data        (wf_wr_data),
      .rf_valid       (rf_rd_valid),
      .rf_ready       (rf_rd_ready),
      .rf_data        (rf_rd_data),
      .ph_st_valid    (ph_st_valid),
      .ph_st_data     (ph_st_data),
      .ph_sync_valid  (ph_sync_valid),
      .ph_sync_ce     (ph_sync_ce),
      .ph_crc_valid   (ph_crc_valid),
      .ph_crc_ok      (ph_crc_ok),
      .ph_perf_word   (ph_perf_word),
      .ph_rreq_valid  (ph_rreq_valid),
      .ph_rreq_ready  (ph_rreq_ready),
      .ph_rreq_slot   (ph_rreq_slot),
      .ph_rreq_word   (ph_rreq_word),
      .ph_rreq_len    (ph_rreq_len),
      .ph_rdat_valid  (ph_rdat_valid),
      .ph_rdat_ready  (ph_rdat_ready),
      .ph_rdat_data   (ph_rdat_data),
      .ph_rdat_last   (ph_rdat_last),
      .ph_wr_valid    (ph_wr_valid),
      .ph_wr_ready    (ph_wr_ready),
      .ph_wr_slot     (ph_wr_slot),
      .ph_wr_word     (ph_wr_word),
      .ph_wr_data     (ph_wr_data),
      .ph_free_valid  (ph_free_valid),
      .ph_free_ready  (ph_free_ready),
      .ph_free_slot   (ph_free_slot),
      .ph_cw_valid    (ph_cw_valid),
      .ph_cw_ready    (ph_cw_ready),
      .ph_cw_tag      (ph_cw_tag),
      .ph_cw_slot     (ph_cw_slot),
      .ph_cw_cw       (ph_cw_cw),
      .ph_cw_code     (ph_cw_code),
      .ph_cw_rctx     (ph_cw_rctx),
      .ph_cw_rctx_vld (ph_cw_rctx_vld),
      .ph_cw_sweep    (ph_cw_sweep),
      .ph_cw_row      (ph_cw_row),
      .ph_cw_ce       (ph_cw_ce),
      .ph_cw_ones     (ph_cw_ones),
      .cfg_rand_en    (cfg_rand_en),
      .cfg_rand_seed  (cfg_rand_seed)
  );

  // ---------------------------------------------------------------- crossings
  bnf_fifo_async #(
      .WIDTH      (UF_W),
      .DEPTH      (UF_DEPTH),
      .SYNC_STAGES(2)
  ) u_uop_fifo (
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_valid(uf_wr_valid),
      .wr_ready(uf_wr_ready),
      .wr_data (uf_wr_data),
      .rd_clk  (phy_clk),
      .rd_rst_n(phy_rst_n_sync),
      .rd_valid(uf_rd_valid),
      .rd_ready(uf_rd_ready),
      .rd_data (uf_rd_data)
  );

  assign {uq_type, uq_ce, uq_arg, uq_sink} = uf_rd_data;

  bnf_fifo_async #(
      .WIDTH      (16),
      .DEPTH      (WF_DEPTH),
      .SYNC_STAGES(2)
  ) u_wr_fifo (
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_valid(wf_wr_valid),
      .wr_ready(wf_wr_ready),
      .wr_data (wf_wr_data),
      .rd_clk  (phy_clk),
      .rd_rst_n(phy_rst_n_sync),
      .rd_valid(wf_rd_valid),
      .rd_ready(wf_rd_ready),
      .rd_data (wf_rd_data)
  );

  bnf_fifo_async #(
      .WIDTH      (RF_W),
      .DEPTH      (RF_DEPTH),
      .SYNC_STAGES(2)
  ) u_rd_fifo (
      .wr_clk  (phy_clk),
      .wr_rst_n(phy_rst_n_sync),
      .wr_valid(rf_wr_valid),
      .wr_ready(rf_wr_ready),
      .wr_data (rf_wr_data),
      .rd_clk  (clk),
      .rd_rst_n(rst_n),
      .rd_valid(rf_rd_valid),
      .rd_ready(rf_rd_ready),
      .rd_data (rf_rd_data)
  );

  bnf_sync_bit #(
      .WIDTH    (DIES_PER_CH),
      .STAGES   (2),
      .RESET_VAL({DIES_PER_CH{1'b1}})
  ) u_rb_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (phy_rb_n),
      .q    (ph_rb_n)
  );

  bnf_sync_pulse #(
      .STAGES(2)
  ) u_pause_sync (
      .src_clk  (phy_clk),
      .src_rst_n(phy_rst_n_sync),
      .src_pulse(en_pause),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(ph_pause)
  );

  // ---------------------------------------------------------------- PHY side
  bnf_phy_engine #(
      .DIES_PER_CH(DIES_PER_CH),
      .LAND_DEPTH (LAND_DEPTH)
  ) u_engine (
      .clk          (phy_clk),
      .rst_n        (phy_rst_n_sync),
      .uq_valid     (uf_rd_valid),
      .uq_ready     (uf_rd_ready),
      .uq_type      (uq_type),
      .uq_ce        (uq_ce),
      .uq_arg       (uq_arg),
      .uq_sink      (uq_sink),
      .wq_valid     (wf_rd_valid),
      .wq_ready     (wf_rd_ready),
      .wq_data      (wf_rd_data),
      .lq_rd_valid  (rf_wr_valid),
      .lq_rd_ready  (rf_wr_ready),
      .lq_rd_data   (rf_wr_data),
      .phy_cle      (phy_cle),
      .phy_ale      (phy_ale),
      .phy_wen      (phy_wen),
      .phy_ren      (phy_ren),
      .phy_dout     (phy_dout),
      .phy_din      (phy_din),
      .phy_din_valid(phy_din_valid),
      .phy_ce_n     (phy_ce_n),
      .en_pause     (en_pause),
      .en_exec      (en_exec),
      .en_uop_first (en_uop_first),
      .en_inflight  (en_inflight)
  );

  // The engine's state outputs serve the bound checker only.
  wire unused_ok = &{1'b0, en_exec, en_uop_first, en_inflight};

endmodule
