// bnf_buf: codeword buffer manager: banked slot RAM, agent ports, slot credits.
//
// Function: BUF_SLOTS slots of WPS = BC_MAX * Z_MAX / AXI_DW words in BUF_BANKS banks of
//   bnf_ram_1p; word w of slot s in bank (s + w) mod BUF_BANKS at s * WPB + w / BUF_BANKS.
//   Every agent handshake is a streaming port with a small FIFO (bnf_buf_rd_port,
//   bnf_buf_wr_port); each bank arbitrates per cycle, PHY adapters first, then the codec ports,
//   then the DMA (bnf_buf_bank). Slot credits: bnf_buf_pool.
// Ordering: one agent's read data returns in request order; a read request or a free is served
//   after every write that any agent had queued before it (write barrier).
// Latency: read request to first word 4 cycles; one word per cycle per port without conflicts.
// Handshakes: specification "Interfaces", "Buffer agent port"; multi-instance ports are flattened,
//   instance k in bits k*WIDTH +: WIDTH.
`include "bnf_assert.vh"
module bnf_buf #(
    parameter integer NUM_CH    = 8,
    parameter integer NUM_BF    = 2,
    parameter integer AXI_DW    = 128,
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer BUF_SLOTS = 128,
    parameter integer BUF_BANKS = 4
) (
    // clock and reset
    input  wire                                          clk,
    input  wire                                          rst_n,
    // PHY adapters: read request, read data, write, free
    input  wire [                            NUM_CH-1:0] ph_rreq_valid,
    output wire [                            NUM_CH-1:0] ph_rreq_ready,
    input  wire [          NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_rreq_slot,
    input  wire [NUM_CH*$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ph_rreq_word,
    input  wire [NUM_CH*$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ph_rreq_len,
    output wire [                            NUM_CH-1:0] ph_rdat_valid,
    input  wire [                            NUM_CH-1:0] ph_rdat_ready,
    output wire [                     NUM_CH*AXI_DW-1:0] ph_rdat_data,
    output wire [                            NUM_CH-1:0] ph_rdat_last,
    input  wire [                            NUM_CH-1:0] ph_wr_valid,
    output wire [                            NUM_CH-1:0] ph_wr_ready,
    input  wire [          NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_wr_slot,
    input  wire [NUM_CH*$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ph_wr_word,
    input  wire [                     NUM_CH*AXI_DW-1:0] ph_wr_data,
    input  wire [                            NUM_CH-1:0] ph_free_valid,
    output wire [                            NUM_CH-1:0] ph_free_ready,
    input  wire [          NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_free_slot,
    // channel sequencers: slot allocation, first reads (cs_alloc) and the recovery lane of
    // progress requests (cs_rc_alloc: read pool, at most 3 slots); one slot bus per channel
    input  wire [                            NUM_CH-1:0] cs_alloc_valid,
    output wire [                            NUM_CH-1:0] cs_alloc_ready,
    input  wire [                            NUM_CH-1:0] cs_alloc_pool,
    input  wire [                          NUM_CH*4-1:0] cs_alloc_n,
    output wire [                            NUM_CH-1:0] cs_agnt_valid,
    input  wire [                            NUM_CH-1:0] cs_rc_alloc_valid,
    output wire [                            NUM_CH-1:0] cs_rc_alloc_ready,
    input  wire [                          NUM_CH*4-1:0] cs_rc_alloc_n,
    output wire [                            NUM_CH-1:0] cs_rc_agnt_valid,
    output wire [          NUM_CH*$clog2(BUF_SLOTS)-1:0] cs_agnt_slot,
    // encoder: read request, read data, write
    input  wire                                          enc_rreq_valid,
    output wire                                          enc_rreq_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] enc_rreq_slot,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] enc_rreq_word,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] enc_rreq_len,
    output wire                                          enc_rdat_valid,
    input  wire                                          enc_rdat_ready,
    output wire [                            AXI_DW-1:0] enc_rdat_data,
    output wire                                          enc_rdat_last,
    input  wire                                          enc_wr_valid,
    output wire                                          enc_wr_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] enc_wr_slot,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] enc_wr_word,
    input  wire [                            AXI_DW-1:0] enc_wr_data,
    // bit-flip decoders: read request, read data, write
    input  wire [                            NUM_BF-1:0] bf_rreq_valid,
    output wire [                            NUM_BF-1:0] bf_rreq_ready,
    input  wire [          NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_rreq_slot,
    input  wire [NUM_BF*$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bf_rreq_word,
    input  wire [NUM_BF*$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bf_rreq_len,
    output wire [                            NUM_BF-1:0] bf_rdat_valid,
    input  wire [                            NUM_BF-1:0] bf_rdat_ready,
    output wire [                     NUM_BF*AXI_DW-1:0] bf_rdat_data,
    output wire [                            NUM_BF-1:0] bf_rdat_last,
    input  wire [                            NUM_BF-1:0] bf_wr_valid,
    output wire [                            NUM_BF-1:0] bf_wr_ready,
    input  wire [          NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_wr_slot,
    input  wire [NUM_BF*$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bf_wr_word,
    input  wire [                     NUM_BF*AXI_DW-1:0] bf_wr_data,
    // soft-read combiner: three read ports (request, data)
    input  wire                                          sc0_rreq_valid,
    output wire                                          sc0_rreq_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] sc0_rreq_slot,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] sc0_rreq_word,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] sc0_rreq_len,
    output wire                                          sc0_rdat_valid,
    input  wire                                          sc0_rdat_ready,
    output wire [                            AXI_DW-1:0] sc0_rdat_data,
    output wire                                          sc0_rdat_last,
    input  wire                                          sc1_rreq_valid,
    output wire                                          sc1_rreq_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] sc1_rreq_slot,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] sc1_rreq_word,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] sc1_rreq_len,
    output wire                                          sc1_rdat_valid,
    input  wire                                          sc1_rdat_ready,
    output wire [                            AXI_DW-1:0] sc1_rdat_data,
    output wire                                          sc1_rdat_last,
    input  wire                                          sc2_rreq_valid,
    output wire                                          sc2_rreq_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] sc2_rreq_slot,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] sc2_rreq_word,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] sc2_rreq_len,
    output wire                                          sc2_rdat_valid,
    input  wire                                          sc2_rdat_ready,
    output wire [                            AXI_DW-1:0] sc2_rdat_data,
    output wire                                          sc2_rdat_last,
    // min-sum decoder: write
    input  wire                                          ms_wr_valid,
    output wire                                          ms_wr_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] ms_wr_slot,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ms_wr_word,
    input  wire [                            AXI_DW-1:0] ms_wr_data,
    // BCH correction engine: read request, read data, write (single words)
    input  wire                                          bc_rreq_valid,
    output wire                                          bc_rreq_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] bc_rreq_slot,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bc_rreq_word,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bc_rreq_len,
    output wire                                          bc_rdat_valid,
    input  wire                                          bc_rdat_ready,
    output wire [                            AXI_DW-1:0] bc_rdat_data,
    output wire                                          bc_rdat_last,
    input  wire                                          bc_wr_valid,
    output wire                                          bc_wr_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] bc_wr_slot,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bc_wr_word,
    input  wire [                            AXI_DW-1:0] bc_wr_data,
    // DMA host to slot: write, allocate, free
    input  wire                                          dh_wr_valid,
    output wire                                          dh_wr_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] dh_wr_slot,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] dh_wr_word,
    input  wire [                            AXI_DW-1:0] dh_wr_data,
    input  wire                                          dh_alloc_valid,
    output wire                                          dh_alloc_ready,
    input  wire                                          dh_alloc_pool,
    input  wire [                                   3:0] dh_alloc_n,
    output wire                                          dh_agnt_valid,
    output wire [                 $clog2(BUF_SLOTS)-1:0] dh_agnt_slot,
    input  wire                                          dh_free_valid,
    output wire                                          dh_free_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] dh_free_slot,
    // DMA slot to host: read request, read data, free
    input  wire                                          ds_rreq_valid,
    output wire                                          ds_rreq_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] ds_rreq_slot,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ds_rreq_word,
    input  wire [       $clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ds_rreq_len,
    output wire                                          ds_rdat_valid,
    input  wire                                          ds_rdat_ready,
    output wire [                            AXI_DW-1:0] ds_rdat_data,
    output wire                                          ds_rdat_last,
    input  wire                                          ds_free_valid,
    output wire                                          ds_free_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] ds_free_slot,
    // recovery controller: free
    input  wire                                          rc_free_valid,
    output wire                                          rc_free_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] rc_free_slot,
    // die scheduler: free (staged slots of a program that leaves without an operation)
    input  wire                                          sd_free_valid,
    output wire                                          sd_free_ready,
    input  wire [                 $clog2(BUF_SLOTS)-1:0] sd_free_slot,
    // configuration and status
    input  wire [                                   7:0] cfg_pool_read_min,
    output wire [                   $clog2(BUF_SLOTS):0] sts_pool_free
);
  localparam integer W = AXI_DW;
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer WPS = BC_MAX * Z_MAX / AXI_DW;
  localparam integer WORD_W = $clog2(WPS);
  localparam integer WPB = WPS / BUF_BANKS;
  localparam integer BKW = $clog2(BUF_BANKS);
  localparam integer DEPTH = BUF_SLOTS * WPB;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer NRD = NUM_CH + NUM_BF + 6;
  localparam integer NWR = NUM_CH + NUM_BF + 4;
  // Allocators: [cs | cs_rc | dh]
  localparam integer NA = 2 * NUM_CH + 1;
  localparam integer NF = NUM_CH + 4;
  // Largest progress allocation (a soft read's three sub-reads): the pool keeps this many slots
  // for the re-reads of live recovery contexts.
  localparam integer BU_PROG_MAX = 3;
  localparam integer WR_DEPTH = 4;
  localparam integer PW = $clog2(WR_DEPTH) + 1;
  localparam integer OW = $clog2(NRD);
  `BNF_ELAB_CHECK(g_chk_banks, BUF_BANKS >= 2 && (1 << BKW) == BUF_BANKS)
  `BNF_ELAB_CHECK(g_chk_wps, WPS * AXI_DW == BC_MAX * Z_MAX && WPB * BUF_BANKS == WPS)
  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 1 && NUM_BF >= 1)

  // Requester vectors: reads [ph | enc | bf | sc0 sc1 sc2 | bc | ds],
  // writes [ph | enc | bf | ms | bc | dh]
  wire [       NRD-1:0] bu_rq_valid;
  wire [       NRD-1:0] bu_rq_ready;
  wire [NRD*SLOT_W-1:0] bu_rq_slot;
  wire [NRD*WORD_W-1:0] bu_rq_word;
  wire [NRD*WORD_W-1:0] bu_rq_len;
  wire [       NRD-1:0] bu_rd_valid;
  wire [       NRD-1:0] bu_rd_ready;
  wire [     NRD*W-1:0] bu_rd_data;
  wire [       NRD-1:0] bu_rd_last;
  wire [       NWR-1:0] bu_wq_valid;
  wire [       NWR-1:0] bu_wq_ready;
  wire [NWR*SLOT_W-1:0] bu_wq_slot;
  wire [NWR*WORD_W-1:0] bu_wq_word;
  wire [     NWR*W-1:0] bu_wq_data;
  // Bank access requests of the requesters
  wire [       NRD-1:0] bu_ra_valid;
  wire [   NRD*BKW-1:0] bu_ra_bank;
  wire [NRD*ADDR_W-1:0] bu_ra_addr;
  wire [       NRD-1:0] bu_ra_last;
  reg  [       NRD-1:0] bu_ra_gnt;
  wire [       NWR-1:0] bu_wa_valid;
  wire [   NWR*BKW-1:0] bu_wa_bank;
  wire [NWR*ADDR_W-1:0] bu_wa_addr;
  wire [     NWR*W-1:0] bu_wa_data;
  reg  [       NWR-1:0] bu_wa_gnt;
  wire [    NWR*PW-1:0] bu_wr_pend;
  // Per bank
  reg  [       NRD-1:0] bu_bk_rd_req    [0:BUF_BANKS-1];
  reg  [       NWR-1:0] bu_bk_wr_req    [0:BUF_BANKS-1];
  wire [       NRD-1:0] bu_bk_rd_gnt    [0:BUF_BANKS-1];
  wire [       NWR-1:0] bu_bk_wr_gnt    [0:BUF_BANKS-1];
  wire [ BUF_BANKS-1:0] bu_bk_ret_valid;
  wire [        OW-1:0] bu_bk_ret_owner [0:BUF_BANKS-1];
  wire [ BUF_BANKS-1:0] bu_bk_ret_last;
  wire [         W-1:0] bu_bk_ret_data  [0:BUF_BANKS-1];
  // Read return per requester
  reg  [       NRD-1:0] bu_ret_valid;
  reg  [     NRD*W-1:0] bu_ret_data;
  reg  [       NRD-1:0] bu_ret_last;
  // Slot credits
  wire [        NA-1:0] bu_al_valid;
  wire [        NA-1:0] bu_al_ready;
  wire [        NA-1:0] bu_al_pool;
  wire [        NA-1:0] bu_al_prog;
  wire [      NA*4-1:0] bu_al_n;
  wire [        NA-1:0] bu_ag_valid;
  wire [    SLOT_W-1:0] bu_ag_slot;
  wire [        NF-1:0] bu_fr_valid;
  wire [        NF-1:0] bu_fr_ready;
  wire [ NF*SLOT_W-1:0] bu_fr_slot;

  // ---------------------------------------------------------------- agent ports to requesters
  assign bu_rq_valid = {
    ds_rreq_valid,
    bc_rreq_valid,
    sc2_rreq_valid,
    sc1_rreq_valid,
    sc0_rreq_valid,
    bf_rreq_valid,
    enc_rreq_valid,
    ph_rreq_valid
  };
  assign bu_rq_slot = {
    ds_rreq_slot,
    bc_rreq_slot,
    sc2_rreq_slot,
    sc1_rreq_slot,
    sc0_rreq_slot,
    bf_rreq_slot,
    enc_rreq_slot,
    ph_rreq_slot
  };
  assign bu_rq_word = {
    ds_rreq_word,
    bc_rreq_word,
    sc2_rreq_word,
    sc1_rreq_word,
    sc0_rreq_word,
    bf_rreq_word,
    enc_rreq_word,
    ph_rreq_word
  };
  assign bu_rq_len = {
    ds_rreq_len,
    bc_rreq_len,
    sc2_rreq_len,
    sc1_rreq_len,
    sc0_rreq_len,
    bf_rreq_len,
    enc_rreq_len,
    ph_rreq_len
  };
  assign bu_rd_ready = {
    ds_rdat_ready,
    bc_rdat_ready,
    sc2_rdat_ready,
    sc1_rdat_ready,
    sc0_rdat_ready,
    bf_rdat_ready,
    enc_rdat_ready,
    ph_rdat_ready
  };

  assign ph_rreq_ready = bu_rq_ready[NUM_CH-1:0];
  assign enc_rreq_ready = bu_rq_ready[NUM_CH];
  assign bf_rreq_ready = bu_rq_ready[NUM_CH+1+:NUM_BF];
  assign sc0_rreq_ready = bu_rq_ready[NUM_CH+1+NUM_BF+0];
  assign sc1_rreq_ready = bu_rq_ready[NUM_CH+1+NUM_BF+1];
  assign sc2_rreq_ready = bu_rq_ready[NUM_CH+1+NUM_BF+2];
  assign bc_rreq_ready = bu_rq_ready[NRD-2];
  assign ds_rreq_ready = bu_rq_ready[NRD-1];
  assign ph_rdat_valid = bu_rd_valid[NUM_CH-1:0];
  assign enc_rdat_valid = bu_rd_valid[NUM_CH];
  assign bf_rdat_valid = bu_rd_valid[NUM_CH+1+:NUM_BF];
  assign sc0_rdat_valid = bu_rd_valid[NUM_CH+1+NUM_BF+0];
  assign sc1_rdat_valid = bu_rd_valid[NUM_CH+1+NUM_BF+1];
  assign sc2_rdat_valid = bu_rd_valid[NUM_CH+1+NUM_BF+2];
  assign bc_rdat_valid = bu_rd_valid[NRD-2];
  assign ds_rdat_valid = bu_rd_valid[NRD-1];
  assign ph_rdat_last = bu_rd_last[NUM_CH-1:0];
  assign enc_rdat_last = bu_rd_last[NUM_CH];
  assign bf_rdat_last = bu_rd_last[NUM_CH+1+:NUM_BF];
  assign sc0_rdat_last = bu_rd_last[NUM_CH+1+NUM_BF+0];
  assign sc1_rdat_last = bu_rd_last[NUM_CH+1+NUM_BF+1];
  assign sc2_rdat_last = bu_rd_last[NUM_CH+1+NUM_BF+2];
  assign bc_rdat_last = bu_rd_last[NRD-2];
  assign ds_rdat_last = bu_rd_last[NRD-1];
  assign ph_rdat_data = bu_rd_data[0+:NUM_CH*W];
  assign enc_rdat_data = bu_rd_data[NUM_CH*W+:W];
  assign bf_rdat_data = bu_rd_data[(NUM_CH+1)*W+:NUM_BF*W];
  assign sc0_rdat_data = bu_rd_data[(NUM_CH+1+NUM_BF+0)*W+:W];
  assign sc1_rdat_data = bu_rd_data[(NUM_CH+1+NUM_BF+1)*W+:W];
  assign sc2_rdat_data = bu_rd_data[(NUM_CH+1+NUM_BF+2)*W+:W];
  assign bc_rdat_data = bu_rd_data[(NRD-2)*W+:W];
  assign ds_rdat_data = bu_rd_data[(NRD-1)*W+:W];

  assign bu_wq_valid = {
    dh_wr_valid, bc_wr_valid, ms_wr_valid, bf_wr_valid, enc_wr_valid, ph_wr_valid
  };
  assign bu_wq_slot = {dh_wr_slot, bc_wr_slot, ms_wr_slot, bf_wr_slot, enc_wr_slot, ph_wr_slot};
  assign bu_wq_word = {dh_wr_word, bc_wr_word, ms_wr_word, bf_wr_word, enc_wr_word, ph_wr_word};
  assign bu_wq_data = {dh_wr_data, bc_wr_data, ms_wr_data, bf_wr_data, enc_wr_data, ph_wr_data};

  assign ph_wr_ready = bu_wq_ready[NUM_CH-1:0];
  assign enc_wr_ready = bu_wq_ready[NUM_CH];
  assign bf_wr_ready = bu_wq_ready[NUM_CH+1+:NUM_BF];
  assign ms_wr_ready = bu_wq_ready[NWR-3];
  assign bc_wr_ready = bu_wq_ready[NWR-2];
  assign dh_wr_ready = bu_wq_ready[NWR-1];

  // ---------------------------------------------------------------- requesters
  genvar r;
  generate
    for (r = 0; r < NRD; r = r + 1) begin : g_rd
      bnf_buf_rd_port #(
          .SLOT_W   (SLOT_W),
          .WORD_W   (WORD_W),
          .W        (W),
          .BKW      (BKW),
          .WPB      (WPB),
          .ADDR_W   (ADDR_W),
          .NWR      (NWR),
          .PW       (PW),
          .REQ_DEPTH(2),
          .RET_DEPTH(4)
      ) u_rd_port (
          .clk       (clk),
          .rst_n     (rst_n),
          .rreq_valid(bu_rq_valid[r]),
          .rreq_ready(bu_rq_ready[r]),
          .rreq_slot (bu_rq_slot[r*SLOT_W+:SLOT_W]),
          .rreq_word (bu_rq_word[r*WORD_W+:WORD_W]),
          .rreq_len  (bu_rq_len[r*WORD_W+:WORD_W]),
          .rdat_valid(bu_rd_valid[r]),
          .rdat_ready(bu_rd_ready[r]),
          .rdat_data (bu_rd_data[r*W+:W]),
          .rdat_last (bu_rd_last[r]),
          .acc_valid (bu_ra_valid[r]),
          .acc_bank  (bu_ra_bank[r*BKW+:BKW]),
          .acc_addr  (bu_ra_addr[r*ADDR_W+:ADDR_W]),
          .acc_last  (bu_ra_last[r]),
          .acc_gnt   (bu_ra_gnt[r]),
          .ret_valid (bu_ret_valid[r]),
          .ret_data  (bu_ret_data[r*W+:W]),
          .ret_last  (bu_ret_last[r]),
          .wr_pend   (bu_wr_pend),
          .wr_pop    (bu_wa_gnt)
      );
    end
    for (r = 0; r < NWR; r = r + 1) begin : g_wr
      bnf_buf_wr_port #(
          .SLOT_W(SLOT_W),
          .WORD_W(WORD_W),
          .W     (W),
          .BKW   (BKW),
          .WPB   (WPB),
          .ADDR_W(ADDR_W),
          .DEPTH (WR_DEPTH)
      ) u_wr_port (
          .clk      (clk),
          .rst_n    (rst_n),
          .wr_valid (bu_wq_valid[r]),
          .wr_ready (bu_wq_ready[r]),
          .wr_slot  (bu_wq_slot[r*SLOT_W+:SLOT_W]),
          .wr_word  (bu_wq_word[r*WORD_W+:WORD_W]),
          .wr_data  (bu_wq_data[r*W+:W]),
          .acc_valid(bu_wa_valid[r]),
          .acc_bank (bu_wa_bank[r*BKW+:BKW]),
          .acc_addr (bu_wa_addr[r*ADDR_W+:ADDR_W]),
          .acc_data (bu_wa_data[r*W+:W]),
          .acc_gnt  (bu_wa_gnt[r]),
          .pend     (bu_wr_pend[r*PW+:PW])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- banks
  // Bank request vectors: a requester names exactly one bank.
  integer b;
  integer q;
  always @* begin
    for (b = 0; b < BUF_BANKS; b = b + 1) begin
      for (q = 0; q < NRD; q = q + 1) begin
        bu_bk_rd_req[b][q] = bu_ra_valid[q] && (bu_ra_bank[q*BKW+:BKW] == b[BKW-1:0]);
      end
      for (q = 0; q < NWR; q = q + 1) begin
        bu_bk_wr_req[b][q] = bu_wa_valid[q] && (bu_wa_bank[q*BKW+:BKW] == b[BKW-1:0]);
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < BUF_BANKS; k = k + 1) begin : g_bank
      bnf_buf_bank #(
          .NRD    (NRD),
          .NWR    (NWR),
          .NRD_PHY(NUM_CH),
          .NWR_PHY(NUM_CH),
          .W      (W),
          .ADDR_W (ADDR_W),
          .DEPTH  (DEPTH)
      ) u_bank (
          .clk      (clk),
          .rst_n    (rst_n),
          .rd_req   (bu_bk_rd_req[k]),
          .rd_addr  (bu_ra_addr),
          .rd_last  (bu_ra_last),
          .rd_gnt   (bu_bk_rd_gnt[k]),
          .wr_req   (bu_bk_wr_req[k]),
          .wr_addr  (bu_wa_addr),
          .wr_data  (bu_wa_data),
          .wr_gnt   (bu_bk_wr_gnt[k]),
          .ret_valid(bu_bk_ret_valid[k]),
          .ret_owner(bu_bk_ret_owner[k]),
          .ret_last (bu_bk_ret_last[k]),
          .ret_data (bu_bk_ret_data[k])
      );
    end
  endgenerate

  // Grants: a requester is granted by the bank it names.
  integer g;
  always @* begin
    bu_ra_gnt = {NRD{1'b0}};
    bu_wa_gnt = {NWR{1'b0}};
    for (g = 0; g < BUF_BANKS; g = g + 1) begin
      bu_ra_gnt = bu_ra_gnt | bu_bk_rd_gnt[g];
      bu_wa_gnt = bu_wa_gnt | bu_bk_wr_gnt[g];
    end
  end

  // Read return routing: a requester has at most one read in each pipeline stage, so at most one
  // bank returns to it in a cycle.
  integer t;
  integer u;
  always @* begin
    bu_ret_valid = {NRD{1'b0}};
    bu_ret_last  = {NRD{1'b0}};
    bu_ret_data  = {NRD * W{1'b0}};
    for (t = 0; t < NRD; t = t + 1) begin
      for (u = 0; u < BUF_BANKS; u = u + 1) begin
        if (bu_bk_ret_valid[u] && (bu_bk_ret_owner[u] == t[OW-1:0])) begin
          bu_ret_valid[t]     = 1'b1;
          bu_ret_last[t]      = bu_ret_last[t] | bu_bk_ret_last[u];
          bu_ret_data[t*W+:W] = bu_ret_data[t*W+:W] | bu_bk_ret_data[u];
        end
      end
    end
  end

  // ---------------------------------------------------------------- slot credits
  // A channel's recovery lane carries only progress requests, its other lane none, so a first
  // read that does not fit never keeps the channel's re-reads from the pool.
  assign bu_al_valid = {dh_alloc_valid, cs_rc_alloc_valid, cs_alloc_valid};
  assign bu_al_pool  = {dh_alloc_pool, {NUM_CH{1'b0}}, cs_alloc_pool};
  assign bu_al_n     = {dh_alloc_n, cs_rc_alloc_n, cs_alloc_n};
  assign bu_al_prog  = {1'b0, {NUM_CH{1'b1}}, {NUM_CH{1'b0}}};
  assign bu_fr_valid = {sd_free_valid, rc_free_valid, ds_free_valid, dh_free_valid, ph_free_valid};
  assign bu_fr_slot  = {sd_free_slot, rc_free_slot, ds_free_slot, dh_free_slot, ph_free_slot};

  bnf_buf_pool #(
      .NA       (NA),
      .NF       (NF),
      .BUF_SLOTS(BUF_SLOTS),
      .NWR      (NWR),
      .PW       (PW),
      .PROG_MAX (BU_PROG_MAX)
  ) u_pool (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (bu_al_valid),
      .alloc_ready      (bu_al_ready),
      .alloc_pool       (bu_al_pool),
      .alloc_n          (bu_al_n),
      .alloc_prog       (bu_al_prog),
      .agnt_valid       (bu_ag_valid),
      .agnt_slot        (bu_ag_slot),
      .free_valid       (bu_fr_valid),
      .free_ready       (bu_fr_ready),
      .free_slot        (bu_fr_slot),
      .wr_pend          (bu_wr_pend),
      .wr_pop           (bu_wa_gnt),
      .cfg_pool_read_min(cfg_pool_read_min),
      .sts_pool_free    (sts_pool_free)
  );

  assign cs_alloc_ready    = bu_al_ready[NUM_CH-1:0];
  assign cs_rc_alloc_ready = bu_al_ready[2*NUM_CH-1:NUM_CH];
  assign dh_alloc_ready    = bu_al_ready[2*NUM_CH];
  assign cs_agnt_valid     = bu_ag_valid[NUM_CH-1:0];
  assign cs_rc_agnt_valid  = bu_ag_valid[2*NUM_CH-1:NUM_CH];
  assign cs_agnt_slot      = {NUM_CH{bu_ag_slot}};
  assign dh_agnt_valid     = bu_ag_valid[2*NUM_CH];
  assign dh_agnt_slot      = bu_ag_slot;
  assign ph_free_ready     = bu_fr_ready[NUM_CH-1:0];
  assign dh_free_ready     = bu_fr_ready[NUM_CH];
  assign ds_free_ready     = bu_fr_ready[NUM_CH+1];
  assign rc_free_ready     = bu_fr_ready[NUM_CH+2];
  assign sd_free_ready     = bu_fr_ready[NUM_CH+3];

endmodule
