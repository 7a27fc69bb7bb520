// bnf_xor_rb: rebuild engine of the cross-die XOR parity (the Cross-die XOR parity page,
//   sections Rebuild read, Member list, Tags of member reads, Abort and reset).
//
// Function: takes one rebuild job at a time from the queue manager's intake (rj_*, one job
//   waiting), fetches its member list over the DMA's host-read requester (ID AXID_XOR_LIST,
//   bnf_xor_rb_ar), checks every entry, then asks the intake for one member read per entry in
//   list order (mr_*; the intake gives it a tag and sends it to the die scheduler as a read of
//   the rebuild's ring), at most RB_PAR in flight. The DMA's slot-to-host path hands each member
//   codeword's information words to the rebuild context (da_*, bnf_xor_rb_ctx) and frees its
//   slot; each member's completion comes from the completion writer (mc_*) instead of the
//   completion ring. When every member read has ended the engine reports the rebuild to the
//   piece tracker (xd_* as its array result, xc_* as its codeword reports): a failed fetch,
//   an invalid entry, a failed member or an abort at once, otherwise after the DMA has written
//   each rebuilt sector to the host (xo_*: release, context readout, result).
// Abort: the rebuild's abort mark stops new member reads; every open member tag is aborted
//   through the abort unit (xa_*); the rebuild reports once every member read has ended.
// Handshakes: rj_*, mr_take, mc_*, rc_taken and da_* are pulses; all others valid/ready, with
//   the requests from registers or from the engine's state flops.
`include "bnf_assert.vh"

module bnf_xor_rb #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer AXI_DW      = 128,
    parameter integer AXI_AW      = 48,
    parameter integer NUM_CODES   = 4,
    parameter integer RB_PAR      = 8,
    parameter integer Z_MAX       = 128,
    parameter integer BC_MAX      = 144,
    parameter integer BUF_SLOTS   = 128
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // configuration and register file
    input  wire [                  NUM_CODES-1:0] rg_code_loaded,
    input  wire                                   rg_perf_clear,
    output wire                                   sts_xor_rb_busy,
    output wire [                           31:0] sts_xor_reb_cnt,
    // rebuild job from the intake (pulse; rj_full keeps the intake from granting another)
    input  wire                                   rj_valid,
    output wire                                   rj_full,
    input  wire [           $clog2(NUM_TAGS)-1:0] rj_tag,
    input  wire [                            1:0] rj_ring,
    input  wire [                            2:0] rj_cws,
    input  wire [                            3:0] rj_cwc,
    input  wire [                            4:0] rj_len,
    input  wire [                     AXI_AW-9:0] rj_list,
    input  wire                                   rj_nopair,
    input  wire                                   rj_nocache,
    // member read request to the intake (mr_take: taken, with its tag)
    output wire                                   mr_valid,
    input  wire                                   mr_take,
    input  wire [           $clog2(NUM_TAGS)-1:0] mr_tag,
    output wire [                            1:0] mr_ring,
    output wire [                            7:0] mr_die,
    output wire [                           19:0] mr_row,
    output wire [                            2:0] mr_cws,
    output wire [                            3:0] mr_cwc,
    output wire [                            1:0] mr_code,
    output wire                                   mr_nopair,
    output wire                                   mr_nocache,
    // member tags and the rebuild tag (levels)
    output wire [                   NUM_TAGS-1:0] xr_member_vec,
    output wire [                   NUM_TAGS-1:0] xr_rb_vec,
    output wire [                            7:0] xr_midx,
    // abort marks, open tags and the abort of member tags
    input  wire [                   NUM_TAGS-1:0] ab_aborted,
    input  wire [                   NUM_TAGS-1:0] pc_open,
    output wire                                   xa_valid,
    input  wire                                   xa_ready,
    output wire [           $clog2(NUM_TAGS)-1:0] xa_tag,
    // member completion from the completion writer (pulse)
    input  wire                                   mc_valid,
    input  wire [           $clog2(NUM_TAGS)-1:0] mc_tag,
    input  wire [                            7:0] mc_status,
    input  wire [                           31:0] mc_word1,
    // the rebuild's completion entry issued (pulse, with its status)
    input  wire                                   rc_taken,
    input  wire [                            7:0] rc_status,
    // reports of the rebuild tag to the piece tracker
    output reg                                    xd_valid,
    input  wire                                   xd_ready,
    output wire [           $clog2(NUM_TAGS)-1:0] xd_tag,
    output reg  [                            7:0] xd_status,
    output reg                                    xc_valid,
    input  wire                                   xc_ready,
    output wire [           $clog2(NUM_TAGS)-1:0] xc_tag,
    output reg  [                            2:0] xc_cw,
    output reg  [                            7:0] xc_status,
    output reg  [                            2:0] xc_tier,
    output reg  [                            5:0] xc_iter,
    output reg  [                           15:0] xc_flips,
    output reg  [                            3:0] xc_retry,
    output reg                                    xc_crc,
    // DMA host-read requester (from bnf_dma_h2s) and the AXI master's port
    input  wire                                   dh_ar_valid,
    output wire                                   dh_ar_ready,
    input  wire [                            3:0] dh_ar_id,
    input  wire [                     AXI_AW-1:0] dh_ar_addr,
    input  wire [                            7:0] dh_ar_len,
    output wire                                   dh_r_valid,
    input  wire                                   dh_r_ready,
    output wire [                            3:0] dh_r_id,
    output wire [                     AXI_DW-1:0] dh_r_data,
    output wire [                            1:0] dh_r_resp,
    output wire                                   dh_r_last,
    output wire                                   m_ar_valid,
    input  wire                                   m_ar_ready,
    output wire [                            3:0] m_ar_id,
    output wire [                     AXI_AW-1:0] m_ar_addr,
    output wire [                            7:0] m_ar_len,
    input  wire                                   m_r_valid,
    output wire                                   m_r_ready,
    input  wire [                            3:0] m_r_id,
    input  wire [                     AXI_DW-1:0] m_r_data,
    input  wire [                            1:0] m_r_resp,
    input  wire                                   m_r_last,
    // member words from the DMA (pulse)
    input  wire                                   da_valid,
    input  wire [                            2:0] da_sec,
    input  wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] da_word,
    input  wire [                     AXI_DW-1:0] da_data,
    // rebuilt sectors to the DMA: release, context readout, result
    output wire                                   xo_valid,
    input  wire                                   xo_ready,
    output wire [           $clog2(NUM_TAGS)-1:0] xo_tag,
    output wire [                            2:0] xo_cw,
    output wire [          $clog2(BUF_SLOTS)-1:0] xo_ctx,
    input  wire                                   xo_rreq_valid,
    output wire                                   xo_rreq_ready,
    input  wire [          $clog2(BUF_SLOTS)-1:0] xo_rreq_ctx,
    input  wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] xo_rreq_word,
    input  wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] xo_rreq_len,
    output wire                                   xo_rdat_valid,
    input  wire                                   xo_rdat_ready,
    output wire [                     AXI_DW-1:0] xo_rdat_data,
    output wire                                   xo_rdat_last,
    input  wire                                   xo_done_valid,
    output wire                                   xo_done_ready,
    input  wire [          $clog2(BUF_SLOTS)-1:0] xo_done_ctx,
    input  wire [                            7:0] xo_done_status
);

  `include "bnf_defs.vh"

  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer NUM_DIES = NUM_CH * DIES_PER_CH;
  localparam integer NBY = AXI_DW / 8;
  localparam integer EPB = AXI_DW / 64;  // list entries per beat
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer PAR_W = (RB_PAR > 1) ? $clog2(RB_PAR) : 1;
  localparam integer LIST_MAX = 31;
  localparam [7:0] NUM_DIES8 = NUM_DIES[7:0];
  localparam [AXI_AW-1:0] NBY_A = {{(AXI_AW - 32) {1'b0}}, NBY[31:0]};
  localparam [7:0] IDX_NONE = 8'hFF;
  localparam [15:0] CNT_SAT = 16'hFFFF;
  // States
  localparam [2:0] RB_IDLE = 3'd0;  // no rebuild
  localparam [2:0] RB_FETCH = 3'd1;  // member list fetch
  localparam [2:0] RB_CHECK = 3'd2;  // fetch result
  localparam [2:0] RB_MEMB = 3'd3;  // member reads
  localparam [2:0] RB_SD = 3'd4;  // the rebuild's array result (xd)
  localparam [2:0] RB_FRPT = 3'd5;  // codeword reports of a failed rebuild (xc)
  localparam [2:0] RB_OUT = 3'd6;  // rebuilt sectors to the host, their reports
  localparam [2:0] RB_CPL = 3'd7;  // wait for the completion entry

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && (1 << TAG_W) == NUM_TAGS)
  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_par, RB_PAR >= 1 && RB_PAR <= 8)
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_dies, NUM_DIES >= 2 && NUM_DIES <= 255)

  // ---------------------------------------------------------------- declarations
  reg  [         2:0] rb_st_q;
  reg  [         2:0] rb_st_nxt;
  reg  [         2:0] rb_after_sd_q;  // state after RB_SD
  // Waiting job
  reg                 pj_valid_q;
  reg  [   TAG_W-1:0] pj_tag_q;
  reg  [         1:0] pj_ring_q;
  reg  [         2:0] pj_cws_q;
  reg  [         3:0] pj_cwc_q;
  reg  [         4:0] pj_len_q;
  reg  [  AXI_AW-9:0] pj_list_q;
  reg                 pj_nopair_q;
  reg                 pj_nocache_q;
  // Active job
  reg  [   TAG_W-1:0] rb_tag_q;
  reg  [         1:0] rb_ring_q;
  reg  [         2:0] rb_cws_q;
  reg  [         3:0] rb_cwc_q;
  reg  [         4:0] rb_len_q;
  reg  [  AXI_AW-9:0] rb_list_q;
  reg                 rb_nopair_q;
  reg                 rb_nocache_q;
  reg  [         7:0] rb_midx_q;
  wire                rb_start;
  wire                rb_abort;
  // List fetch
  wire [         5:0] lf_beats;  // beats of the list
  reg  [         5:0] lf_ar_beat_q;  // beats requested
  reg  [         5:0] lf_r_beat_q;  // beats received
  reg                 lf_ar_req_q;
  reg  [         7:0] lf_ar_len_q;
  reg  [  AXI_AW-1:0] lf_ar_addr_q;
  wire                lf_ar_fire;
  wire                lf_r_fire;
  wire                lf_done;
  wire [         5:0] lf_left;
  wire                xl_ar_ready;
  wire                xl_r_valid;
  wire [  AXI_DW-1:0] xl_r_data;
  wire [         1:0] xl_r_resp;
  reg                 lf_err_q;
  reg                 lf_inv_q;
  reg  [         4:0] lf_inv_idx_q;
  reg  [         7:0] en_die_q                                                  [0:LIST_MAX-1];
  reg  [        19:0] en_row_q                                                  [0:LIST_MAX-1];
  reg  [         1:0] en_code_q                                                 [0:LIST_MAX-1];
  // Member reads
  reg  [  RB_PAR-1:0] mb_v_q;
  reg  [  RB_PAR-1:0] mb_ab_q;
  reg  [   TAG_W-1:0] mb_tag_q                                                  [  0:RB_PAR-1];
  reg  [         4:0] mb_idx_q                                                  [  0:RB_PAR-1];
  reg  [         4:0] mb_issued_q;
  reg  [         4:0] mb_ended_q;
  reg                 mb_fail_q;
  reg  [         4:0] mb_fail_idx_q;
  reg  [   PAR_W-1:0] mb_free_idx;
  reg                 mb_free_any;
  reg  [   PAR_W-1:0] mb_hit_idx;
  reg                 mb_hit;
  reg  [   PAR_W-1:0] mb_ab_idx;
  reg                 mb_ab_any;
  reg  [NUM_TAGS-1:0] mb_vec_q;
  // Decode summary over the member codewords
  reg  [         5:0] sm_iter_q;
  reg  [         2:0] sm_tier_q;
  reg  [         3:0] sm_retry_q;
  reg                 sm_crc_q;
  reg  [        15:0] sm_flips_q;
  wire [        16:0] sm_flips_sum;
  // Reports and rebuilt sectors
  reg  [         3:0] rp_sent_q;  // codeword reports taken by the piece tracker
  reg  [         3:0] xo_rel_q;  // sectors released to the DMA
  wire                xc_load;
  reg  [         2:0] xc_cw_nxt;
  reg  [         7:0] xc_status_nxt;
  // Counters
  reg  [        15:0] cn_ok_q;
  reg  [        15:0] cn_fail_q;

  // ---------------------------------------------------------------- waiting job
  assign rj_full  = pj_valid_q;
  assign rb_start = (rb_st_q == RB_IDLE) && pj_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pj_valid_q <= 1'b0;
    end else if (rj_valid) begin
      pj_valid_q <= 1'b1;
    end else if (rb_start) begin
      pj_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rj_valid) begin
      pj_tag_q     <= rj_tag;
      pj_ring_q    <= rj_ring;
      pj_cws_q     <= rj_cws;
      pj_cwc_q     <= rj_cwc;
      pj_len_q     <= rj_len;
      pj_list_q    <= rj_list;
      pj_nopair_q  <= rj_nopair;
      pj_nocache_q <= rj_nocache;
    end
    if (rb_start) begin
      rb_tag_q     <= pj_tag_q;
      rb_ring_q    <= pj_ring_q;
      rb_cws_q     <= pj_cws_q;
      rb_cwc_q     <= pj_cwc_q;
      rb_len_q     <= pj_len_q;
      rb_list_q    <= pj_list_q;
      rb_nopair_q  <= pj_nopair_q;
      rb_nocache_q <= pj_nocache_q;
    end
  end

  assign rb_abort = (rb_st_q != RB_IDLE) && ab_aborted[rb_tag_q];

  // ---------------------------------------------------------------- list fetch
  // L entries of 8 bytes: L beats at 64 bits, (L + 1) / 2 at 128; bursts of at most 16 beats
  // (a 256-byte aligned list never crosses 4 KiB). An aborted rebuild issues no further burst.
  assign lf_beats = (EPB == 2) ? ({1'b0, rb_len_q} + 6'd1) >> 1 : {1'b0, rb_len_q};
  assign lf_ar_fire = lf_ar_req_q && xl_ar_ready;
  assign lf_r_fire = xl_r_valid;
  assign lf_done    = (rb_st_q == RB_FETCH) && !lf_ar_req_q && (lf_r_beat_q == lf_ar_beat_q) &&
      ((lf_ar_beat_q == lf_beats) || rb_abort);

  assign lf_left = lf_beats - lf_ar_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_ar_req_q <= 1'b0;
    end else if (lf_ar_fire) begin
      lf_ar_req_q <= 1'b0;
    end else if ((rb_st_q == RB_FETCH) && !lf_ar_req_q && !rb_abort &&
                 (lf_ar_beat_q != lf_beats) && (lf_r_beat_q == lf_ar_beat_q)) begin
      lf_ar_req_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rb_start) begin
      lf_ar_beat_q <= 6'd0;
      lf_r_beat_q  <= 6'd0;
    end else begin
      if ((rb_st_q == RB_FETCH) && !lf_ar_req_q && !rb_abort && (lf_ar_beat_q != lf_beats) &&
          (lf_r_beat_q == lf_ar_beat_q)) begin
        lf_ar_len_q  <= (lf_left > 6'd16) ? 8'd15 : {2'd0, lf_left} - 8'd1;
        lf_ar_addr_q <= {rb_list_q, 8'd0} + {{(AXI_AW - 6) {1'b0}}, lf_ar_beat_q} * NBY_A;
      end
      if (lf_ar_fire) begin
        lf_ar_beat_q <= lf_ar_beat_q + {1'b0, lf_ar_len_q[4:0]} + 6'd1;
      end
      if (lf_r_fire) begin
        lf_r_beat_q <= lf_r_beat_q + 6'd1;
      end
    end
  end

  // Entry checks: die below NUM_DIES, code below NUM_CODES and loaded, reserved bits zero.
  wire [NUM_CODES+3:0] lf_loaded_pad;
  assign lf_loaded_pad = {4'd0, rg_code_loaded};

  // Row bits [19:0] are not checked (every row value is legal).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic f_entry_ok(input [63:0] e, input [NUM_CODES+3:0] loaded);
    begin
      f_entry_ok = (e[31:24] < NUM_DIES8) && loaded[{1'b0, e[33:32]}] && (e[23:20] == 4'd0) &&
          (e[63:34] == 30'd0);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  integer ei;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_err_q     <= 1'b0;
      lf_inv_q     <= 1'b0;
      lf_inv_idx_q <= 5'd0;
    end else if (rb_start) begin
      lf_err_q <= 1'b0;
      lf_inv_q <= 1'b0;
    end else if (lf_r_fire) begin
      if (xl_r_resp[1]) begin
        lf_err_q <= 1'b1;
      end
      for (ei = EPB - 1; ei >= 0; ei = ei - 1) begin
        // entry index of the beat's lane: beat * EPB + lane
        if (!lf_inv_q && (((EPB == 2) ? ({lf_r_beat_q[4:0], 1'b0} + ei[5:0]) :
            {1'b0, lf_r_beat_q[4:0]}) < {1'b0, rb_len_q}) && !f_entry_ok(
                xl_r_data[ei*64+:64], lf_loaded_pad
            )) begin
          lf_inv_q     <= 1'b1;
          lf_inv_idx_q <= (EPB == 2) ? {lf_r_beat_q[3:0], ei[0]} : lf_r_beat_q[4:0];
        end
      end
    end
  end

  integer ew;
  always @(posedge clk) begin
    if (lf_r_fire) begin
      for (ew = 0; ew < EPB; ew = ew + 1) begin
        if (EPB == 2) begin
          en_die_q[{lf_r_beat_q[3:0], ew[0]}]  <= xl_r_data[ew*64+24+:8];
          en_row_q[{lf_r_beat_q[3:0], ew[0]}]  <= xl_r_data[ew*64+:20];
          en_code_q[{lf_r_beat_q[3:0], ew[0]}] <= xl_r_data[ew*64+32+:2];
        end else begin
          en_die_q[lf_r_beat_q[4:0]]  <= xl_r_data[ew*64+24+:8];
          en_row_q[lf_r_beat_q[4:0]]  <= xl_r_data[ew*64+:20];
          en_code_q[lf_r_beat_q[4:0]] <= xl_r_data[ew*64+32+:2];
        end
      end
    end
  end

  bnf_xor_rb_ar #(
      .AXI_DW(AXI_DW),
      .AXI_AW(AXI_AW)
  ) u_ar (
      .clk        (clk),
      .rst_n      (rst_n),
      .xl_ar_valid(lf_ar_req_q),
      .xl_ar_ready(xl_ar_ready),
      .xl_ar_addr (lf_ar_addr_q),
      .xl_ar_len  (lf_ar_len_q),
      .xl_r_valid (xl_r_valid),
      .xl_r_data  (xl_r_data),
      .xl_r_resp  (xl_r_resp),
      .dh_ar_valid(dh_ar_valid),
      .dh_ar_ready(dh_ar_ready),
      .dh_ar_id   (dh_ar_id),
      .dh_ar_addr (dh_ar_addr),
      .dh_ar_len  (dh_ar_len),
      .dh_r_valid (dh_r_valid),
      .dh_r_ready (dh_r_ready),
      .dh_r_id    (dh_r_id),
      .dh_r_data  (dh_r_data),
      .dh_r_resp  (dh_r_resp),
      .dh_r_last  (dh_r_last),
      .m_ar_valid (m_ar_valid),
      .m_ar_ready (m_ar_ready),
      .m_ar_id    (m_ar_id),
      .m_ar_addr  (m_ar_addr),
      .m_ar_len   (m_ar_len),
      .m_r_valid  (m_r_valid),
      .m_r_ready  (m_r_ready),
      .m_r_id     (m_r_id),
      .m_r_data   (m_r_data),
      .m_r_resp   (m_r_resp),
      .m_r_last   (m_r_last)
  );

  // ---------------------------------------------------------------- member reads
  integer k;
  always @* begin
    mb_free_any = 1'b0;
    mb_free_idx = {PAR_W{1'b0}};
    mb_hit      = 1'b0;
    mb_hit_idx  = {PAR_W{1'b0}};
    mb_ab_any   = 1'b0;
    mb_ab_idx   = {PAR_W{1'b0}};
    for (k = RB_PAR - 1; k >= 0; k = k - 1) begin
      if (!mb_v_q[k]) begin
        mb_free_any = 1'b1;
        mb_free_idx = k[PAR_W-1:0];
      end
      if (mb_v_q[k] && (mb_tag_q[k] == mc_tag)) begin
        mb_hit     = 1'b1;
        mb_hit_idx = k[PAR_W-1:0];
      end
      if (mb_v_q[k] && !mb_ab_q[k] && pc_open[mb_tag_q[k]] && !ab_aborted[mb_tag_q[k]]) begin
        mb_ab_any = 1'b1;
        mb_ab_idx = k[PAR_W-1:0];
      end
    end
  end

  assign mr_valid   = (rb_st_q == RB_MEMB) && !rb_abort && (mb_issued_q != rb_len_q) && mb_free_any;
  assign mr_ring    = rb_ring_q;
  assign mr_die     = en_die_q[mb_issued_q];
  assign mr_row     = en_row_q[mb_issued_q];
  assign mr_cws     = rb_cws_q;
  assign mr_cwc     = rb_cwc_q;
  assign mr_code    = en_code_q[mb_issued_q];
  assign mr_nopair  = rb_nopair_q;
  assign mr_nocache = rb_nocache_q;

  assign xa_valid   = rb_abort && mb_ab_any;
  assign xa_tag     = mb_tag_q[mb_ab_idx];

  integer m;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_v_q        <= {RB_PAR{1'b0}};
      mb_ab_q       <= {RB_PAR{1'b0}};
      mb_vec_q      <= {NUM_TAGS{1'b0}};
      mb_issued_q   <= 5'd0;
      mb_ended_q    <= 5'd0;
      mb_fail_q     <= 1'b0;
      mb_fail_idx_q <= 5'd0;
    end else if (rb_start) begin
      mb_issued_q <= 5'd0;
      mb_ended_q  <= 5'd0;
      mb_fail_q   <= 1'b0;
    end else begin
      if (mr_valid && mr_take) begin
        mb_v_q[mb_free_idx]  <= 1'b1;
        mb_ab_q[mb_free_idx] <= 1'b0;
        mb_vec_q[mr_tag]     <= 1'b1;
        mb_issued_q          <= mb_issued_q + 5'd1;
      end
      if (xa_valid && xa_ready) begin
        mb_ab_q[mb_ab_idx] <= 1'b1;
      end
      if (mc_valid && mb_hit) begin
        mb_v_q[mb_hit_idx] <= 1'b0;
        mb_vec_q[mc_tag]   <= 1'b0;
        mb_ended_q         <= mb_ended_q + 5'd1;
        if ((mc_status != ST_OK) && (!mb_fail_q || (mb_idx_q[mb_hit_idx] < mb_fail_idx_q))) begin
          mb_fail_q     <= 1'b1;
          mb_fail_idx_q <= mb_idx_q[mb_hit_idx];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < RB_PAR; m = m + 1) begin
      if (mr_valid && mr_take && (mb_free_idx == m[PAR_W-1:0])) begin
        mb_tag_q[m] <= mr_tag;
        mb_idx_q[m] <= mb_issued_q;
      end
    end
  end

  assign xr_member_vec = mb_vec_q;

  // Decode summary of the member reads (each member's completion word 1): most iterations,
  // highest tier, most retry steps, CRC flag, flips summed and saturated.
  assign sm_flips_sum  = {1'b0, sm_flips_q} + {1'b0, mc_word1[31:16]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_iter_q  <= 6'd0;
      sm_tier_q  <= 3'd0;
      sm_retry_q <= 4'd0;
      sm_crc_q   <= 1'b0;
      sm_flips_q <= 16'd0;
    end else if (rb_start) begin
      sm_iter_q  <= 6'd0;
      sm_tier_q  <= 3'd0;
      sm_retry_q <= 4'd0;
      sm_crc_q   <= 1'b0;
      sm_flips_q <= 16'd0;
    end else if (mc_valid && mb_hit) begin
      if (mc_word1[5:0] > sm_iter_q) sm_iter_q <= mc_word1[5:0];
      if (mc_word1[8:6] != TIER_NONE && mc_word1[8:6] > sm_tier_q) sm_tier_q <= mc_word1[8:6];
      if (mc_word1[12:9] > sm_retry_q) sm_retry_q <= mc_word1[12:9];
      if (mc_word1[15]) sm_crc_q <= 1'b1;
      sm_flips_q <= sm_flips_sum[16] ? 16'hFFFF : sm_flips_sum[15:0];
    end
  end

  // ---------------------------------------------------------------- state machine
  wire mb_all_ended;
  assign mb_all_ended = (mb_ended_q == mb_issued_q) && ((mb_issued_q == rb_len_q) || rb_abort);

  always @* begin
    rb_st_nxt = rb_st_q;
    case (rb_st_q)
      RB_IDLE:  if (rb_start) rb_st_nxt = RB_FETCH;
      RB_FETCH: if (lf_done) rb_st_nxt = RB_CHECK;
      RB_CHECK: begin
        if (rb_abort || lf_err_q || lf_inv_q) begin
          rb_st_nxt = RB_SD;
        end else begin
          rb_st_nxt = RB_MEMB;
        end
      end
      RB_MEMB:  if (mb_all_ended) rb_st_nxt = RB_SD;
      RB_SD:    if (xd_valid && xd_ready) rb_st_nxt = rb_after_sd_q;
      RB_FRPT:  if (xc_valid && xc_ready && (rp_sent_q + 4'd1 == rb_cwc_q)) rb_st_nxt = RB_CPL;
      RB_OUT:   if (xc_valid && xc_ready && (rp_sent_q + 4'd1 == rb_cwc_q)) rb_st_nxt = RB_CPL;
      default:  if (rc_taken) rb_st_nxt = RB_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_st_q <= RB_IDLE;
    end else begin
      rb_st_q <= rb_st_nxt;
    end
  end

  // The array result: ABORTED, HOST_RD_ERR or INVALID complete the rebuild alone (every
  // codeword failed, no summary); OK is followed by the codeword reports.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xd_valid      <= 1'b0;
      xd_status     <= ST_OK;
      rb_after_sd_q <= RB_CPL;
      rb_midx_q     <= IDX_NONE;
    end else begin
      if (rb_start) begin
        rb_midx_q <= IDX_NONE;
      end
      if ((rb_st_q == RB_CHECK) && (rb_abort || lf_err_q || lf_inv_q)) begin
        xd_valid      <= 1'b1;
        xd_status     <= rb_abort ? ST_ABORTED : (lf_err_q ? ST_HOST_RD_ERR : ST_INVALID);
        rb_after_sd_q <= RB_CPL;
        if (!rb_abort && !lf_err_q) begin
          rb_midx_q <= {3'd0, lf_inv_idx_q};
        end
      end else if ((rb_st_q == RB_MEMB) && mb_all_ended) begin
        xd_valid      <= 1'b1;
        xd_status     <= rb_abort ? ST_ABORTED : ST_OK;
        rb_after_sd_q <= rb_abort ? RB_CPL : (mb_fail_q ? RB_FRPT : RB_OUT);
        if (!rb_abort && mb_fail_q) begin
          rb_midx_q <= {3'd0, mb_fail_idx_q};
        end
      end else if (xd_valid && xd_ready) begin
        xd_valid <= 1'b0;
      end
    end
  end

  assign xd_tag = rb_tag_q;

  // Rebuilt sectors: released in order to the DMA, which reads them from the context, writes
  // them to the host with its CRC check and returns each result (xo_done, any order).
  assign xo_valid = (rb_st_q == RB_OUT) && (xo_rel_q != rb_cwc_q);
  assign xo_tag   = rb_tag_q;
  assign xo_cw    = rb_cws_q + xo_rel_q[2:0];
  assign xo_ctx   = {{(SLOT_W - 3) {1'b0}}, xo_rel_q[2:0]};
  assign xo_done_ready = (rb_st_q == RB_OUT) && !xc_valid;

  always @(posedge clk) begin
    if (rb_start) begin
      xo_rel_q <= 4'd0;
    end else if (xo_valid && xo_ready) begin
      xo_rel_q <= xo_rel_q + 4'd1;
    end
  end

  // Codeword reports: the first carries the members' decode summary, the others none (tier
  // TIER_NONE); a failed rebuild reports every codeword UNCORR, a written one the DMA's result.
  assign xc_load = !xc_valid && (((rb_st_q == RB_FRPT) && (rp_sent_q != rb_cwc_q)) ||
                                 (xo_done_valid && xo_done_ready));

  always @* begin
    if (rb_st_q == RB_FRPT) begin
      xc_cw_nxt     = rb_cws_q + rp_sent_q[2:0];
      xc_status_nxt = ST_UNCORR;
    end else begin
      xc_cw_nxt     = rb_cws_q + xo_done_ctx[2:0];
      xc_status_nxt = xo_done_status;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xc_valid  <= 1'b0;
      rp_sent_q <= 4'd0;
    end else begin
      if (rb_start) begin
        rp_sent_q <= 4'd0;
      end else if (xc_valid && xc_ready) begin
        rp_sent_q <= rp_sent_q + 4'd1;
      end
      if (xc_load) begin
        xc_valid <= 1'b1;
      end else if (xc_ready) begin
        xc_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (xc_load) begin
      xc_cw <= xc_cw_nxt;
      xc_status <= xc_status_nxt;
      xc_tier <= (rp_sent_q == 4'd0) ? sm_tier_q : TIER_NONE;
      xc_iter <= (rp_sent_q == 4'd0) ? sm_iter_q : 6'd0;
      xc_flips <= (rp_sent_q == 4'd0) ? sm_flips_q : 16'd0;
      xc_retry <= (rp_sent_q == 4'd0) ? sm_retry_q : 4'd0;
      xc_crc    <= ((rp_sent_q == 4'd0) && sm_crc_q) ||
          ((rb_st_q == RB_OUT) && (xo_done_status == ST_UNCORR));
    end
  end

  assign xc_tag = rb_tag_q;
  assign xr_rb_vec = (rb_st_q == RB_IDLE) ? {NUM_TAGS{1'b0}} :
      ({{(NUM_TAGS - 1) {1'b0}}, 1'b1} << rb_tag_q);
  assign xr_midx = rb_midx_q;

  // ---------------------------------------------------------------- rebuild context
  bnf_xor_rb_ctx #(
      .AXI_DW(AXI_DW),
      .Z_MAX (Z_MAX),
      .BC_MAX(BC_MAX)
  ) u_ctx (
      .clk     (clk),
      .rst_n   (rst_n),
      .clr     (rb_start),
      .ko_en   (!rb_len_q[0]),
      .da_valid(da_valid),
      .da_sec  (da_sec),
      .da_word (da_word),
      .da_data (da_data),
      .rq_valid(xo_rreq_valid),
      .rq_ready(xo_rreq_ready),
      .rq_sec  (xo_rreq_ctx[2:0]),
      .rq_word (xo_rreq_word),
      .rq_len  (xo_rreq_len),
      .rd_valid(xo_rdat_valid),
      .rd_ready(xo_rdat_ready),
      .rd_data (xo_rdat_data),
      .rd_last (xo_rdat_last)
  );

  // ---------------------------------------------------------------- counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cn_ok_q   <= 16'd0;
      cn_fail_q <= 16'd0;
    end else if (rg_perf_clear) begin
      cn_ok_q   <= 16'd0;
      cn_fail_q <= 16'd0;
    end else if (rc_taken) begin
      if (rc_status == ST_REBUILT) begin
        if (cn_ok_q != CNT_SAT) cn_ok_q <= cn_ok_q + 16'd1;
      end else begin
        if (cn_fail_q != CNT_SAT) cn_fail_q <= cn_fail_q + 16'd1;
      end
    end
  end

  assign sts_xor_reb_cnt = {cn_fail_q, cn_ok_q};
  assign sts_xor_rb_busy = (rb_st_q != RB_IDLE);

  wire rb_unused;
  assign rb_unused = ^{xo_rreq_ctx[SLOT_W-1:3], xo_done_ctx[SLOT_W-1:3], lf_r_beat_q[5],
                      mc_word1[14:13], xl_r_resp[0]};

endmodule
