// bnf_dma_s2h: DMA slot to host (read data) with CRC-32 check.
//
// Function: per sector released by the recovery controller (rc_s2h): look up the command's host
//   addresses in the tag table (ds_tt_tag, qm_tt_* one cycle later), read the slot's
//   information words, write the 2,048 data bytes to daddr + (cw - cw_start) * 2048 and the
//   32-byte record (28 metadata bytes and the stored CRC) to maddr + (cw - cw_start) * 32 over
//   AXI (IDs 11-15, one per sector context, bursts of at most 16 beats, no 4 KiB crossing),
//   check the CRC-32 of bytes 0..2075 against bytes 2076..2079, and after the last B response
//   free the slot and report ds_done (OK, HOST_WR_ERR, UNCORR on a CRC mismatch, ABORTED).
// Structure: five sector contexts; one burst engine issues AW and the buffer read request of
//   each burst together, one context at a time; the W stream (bnf_dma_s2h_wstr) takes the
//   buffer's words in order (wlast = the buffer's last of each request) and checks the CRC;
//   B responses count per context by ID; bnf_dma_s2h_fin frees the slot and reports.
// Rebuild reads (the Cross-die XOR parity page): a sector of a member read (xr_member_vec)
//   issues its buffer reads as any sector but no AW: its words go to the rebuild context
//   (da_*, pulses) instead of W, each burst counts as answered when its last word has passed,
//   and the slot is freed and ds_done reported as for any sector (CRC checked). A rebuilt
//   sector (xo_*, released by the rebuild engine, ahead of rc_s2h) is written to the host as
//   any sector, its words read from the rebuild context (xo_rreq, xo_rdat) instead of the
//   buffer; it frees no slot and reports to the engine (xo_done) instead of rc_done.
// Abort: no further burst of an aborted tag (burst boundary); issued bursts complete.
// Handshakes: valid/ready; AW and the buffer read request come from registers.
`include "bnf_assert.vh"
module bnf_dma_s2h #(
    parameter integer NUM_TAGS  = 64,
    parameter integer AXI_DW    = 128,
    parameter integer AXI_AW    = 48,
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer BUF_SLOTS = 128
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // sector release from the recovery controller
    input  wire                                   rc_s2h_valid,
    output wire                                   rc_s2h_ready,
    input  wire [           $clog2(NUM_TAGS)-1:0] rc_s2h_tag,
    input  wire [          $clog2(BUF_SLOTS)-1:0] rc_s2h_ctx,
    input  wire [          $clog2(BUF_SLOTS)-1:0] rc_s2h_slot,
    input  wire [                            2:0] rc_s2h_cw,
    // tag-table lookup
    output wire                                   ds_tt_req,
    output wire [           $clog2(NUM_TAGS)-1:0] ds_tt_tag,
    input  wire [                     AXI_AW-1:0] qm_tt_daddr,
    input  wire [                     AXI_AW-1:0] qm_tt_maddr,
    input  wire [                            2:0] qm_tt_cw_start,
    input  wire                                   qm_tt_aborted,
    // buffer agent ds: read request, read data, free
    output wire                                   ds_rreq_valid,
    input  wire                                   ds_rreq_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] ds_rreq_slot,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ds_rreq_word,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] ds_rreq_len,
    input  wire                                   ds_rdat_valid,
    output wire                                   ds_rdat_ready,
    input  wire [                     AXI_DW-1:0] ds_rdat_data,
    input  wire                                   ds_rdat_last,
    output wire                                   ds_free_valid,
    input  wire                                   ds_free_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] ds_free_slot,
    // AXI write requester
    output wire                                   ds_aw_valid,
    input  wire                                   ds_aw_ready,
    output wire [                            3:0] ds_aw_id,
    output wire [                     AXI_AW-1:0] ds_aw_addr,
    output wire [                            7:0] ds_aw_len,
    output wire                                   ds_w_valid,
    input  wire                                   ds_w_ready,
    output wire [                     AXI_DW-1:0] ds_w_data,
    output wire [                   AXI_DW/8-1:0] ds_w_strb,
    output wire                                   ds_w_last,
    input  wire                                   ds_b_valid,
    output wire                                   ds_b_ready,
    input  wire [                            3:0] ds_b_id,
    input  wire [                            1:0] ds_b_resp,
    // sector written, to the recovery controller
    output wire                                   ds_done_valid,
    input  wire                                   ds_done_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] ds_done_ctx,
    output wire [                            7:0] ds_done_status,
    // abort broadcast
    input  wire                                   qm_abort_valid,
    input  wire [           $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    // rebuild engine: member tags, member words, rebuilt sectors
    input  wire [                   NUM_TAGS-1:0] xr_member_vec,
    output wire                                   da_valid,
    output wire [                            2:0] da_sec,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] da_word,
    output wire [                     AXI_DW-1:0] da_data,
    input  wire                                   xo_valid,
    output wire                                   xo_ready,
    input  wire [           $clog2(NUM_TAGS)-1:0] xo_tag,
    input  wire [                            2:0] xo_cw,
    input  wire [          $clog2(BUF_SLOTS)-1:0] xo_ctx,
    output wire                                   xo_rreq_valid,
    input  wire                                   xo_rreq_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] xo_rreq_ctx,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] xo_rreq_word,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] xo_rreq_len,
    input  wire                                   xo_rdat_valid,
    output wire                                   xo_rdat_ready,
    input  wire [                     AXI_DW-1:0] xo_rdat_data,
    input  wire                                   xo_rdat_last,
    output wire                                   xo_done_valid,
    input  wire                                   xo_done_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] xo_done_ctx,
    output wire [                            7:0] xo_done_status
);
  // The shared encodings are included whole; this module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam integer W = AXI_DW;
  localparam integer NBY = W / 8;
  localparam integer LNB = $clog2(NBY);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DATA_WORDS = SECTOR_DATA_BYTES / NBY;
  localparam integer META_BEATS = META_REC_BYTES / NBY;
  localparam integer NC = 5;
  localparam integer CXW = 3;
  localparam integer LW = 10;
  localparam [LW-1:0] LEFT_INIT = DATA_WORDS[LW-1:0];
  localparam [LW-1:0] BURST_MAX = 16;
  localparam [7:0] META_LEN = META_BEATS[7:0] - 8'd1;
  localparam [WORD_W-1:0] META_LEN_W = META_BEATS[WORD_W-1:0] - {{(WORD_W - 1) {1'b0}}, 1'b1};
  localparam [WORD_W-1:0] WORD_META = DATA_WORDS[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_ONE = 1;
  // Context states
  localparam [1:0] CX_IDLE = 2'd0;  // free
  localparam [1:0] CX_QUEUED = 2'd1;  // looked up, waiting for the burst engine
  localparam [1:0] CX_XFER = 2'd2;  // bursts being issued or answered
  localparam [1:0] CX_FIN = 2'd3;  // every burst answered: free the slot and report
  // Burst engine phases
  localparam [1:0] BE_IDLE = 2'd0;  // no context
  localparam [1:0] BE_ADDR = 2'd1;  // forming the sector's host addresses
  localparam [1:0] BE_DATA = 2'd2;  // data bursts
  localparam [1:0] BE_META = 2'd3;  // the metadata record burst
  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_ids, AXID_DMA_WR_N == NC[3:0])

  // ---------------------------------------------------------------- declarations
  // Lookup register
  reg                     lk_valid_q;
  reg                     lk_age_q;
  reg                     lk_abort_q;
  reg     [    TAG_W-1:0] lk_tag_q;
  reg     [   SLOT_W-1:0] lk_ctx_q;
  reg     [   SLOT_W-1:0] lk_slot_q;
  reg     [          2:0] lk_cw_q;
  reg                     lk_rbo_q;
  wire                    lk_acc_xo;
  wire    [    TAG_W-1:0] lk_in_tag;
  reg     [       NC-1:0] cx_memb_q;
  reg     [       NC-1:0] cx_rbo_q;
  reg                     rq_rbo_q;
  wire                    wm_end;
  wire    [      CXW-1:0] wm_ctx;
  wire                    fn_free_valid;
  wire                    fn_free_ready;
  wire                    fn_done_valid;
  wire                    fn_done_ready;
  wire    [   SLOT_W-1:0] fn_done_ctx;
  wire    [          7:0] fn_done_status;
  wire                    lk_accept;
  wire                    lk_capture;
  wire                    lk_dead;
  reg     [       NC-1:0] lk_new_one;
  reg     [      CXW-1:0] lk_new_idx;
  wire                    lk_any_idle;
  // Contexts
  reg     [          1:0] cx_st_q        [0:NC-1];
  reg     [          1:0] cx_st_nxt      [0:NC-1];
  reg     [       NC-1:0] cx_abort_q;
  reg     [       NC-1:0] cx_werr_q;
  reg     [       NC-1:0] cx_crcerr_q;
  reg     [       NC-1:0] cx_idone_q;
  reg     [    TAG_W-1:0] cx_tag_q       [0:NC-1];
  reg     [   SLOT_W-1:0] cx_ctx_q       [0:NC-1];
  reg     [   SLOT_W-1:0] cx_slot_q      [0:NC-1];
  reg     [          2:0] cx_cwrel_q     [0:NC-1];
  reg     [   AXI_AW-1:0] cx_daddr_q     [0:NC-1];
  reg     [   AXI_AW-1:0] cx_maddr_q     [0:NC-1];
  reg     [          3:0] cx_issued_q    [0:NC-1];
  reg     [          3:0] cx_bdone_q     [0:NC-1];
  reg     [       NC-1:0] cx_idle;
  reg     [       NC-1:0] cx_end;
  // Order FIFO and burst engine
  wire                    of_valid;
  wire                    of_ready;
  wire    [      CXW-1:0] of_head;
  wire                    of_pop;
  wire    [          3:0] of_count;
  reg     [          1:0] be_ph_q;
  reg     [          1:0] be_ph_nxt;
  reg     [      CXW-1:0] be_ctx_q;
  reg     [   AXI_AW-1:0] be_daddr_q;
  reg     [   AXI_AW-1:0] be_maddr_q;
  reg     [       LW-1:0] be_left_q;
  reg     [   WORD_W-1:0] be_word_q;
  wire    [         13:0] be_to4k_bytes;
  wire    [       LW-1:0] be_to4k_beats;
  reg     [       LW-1:0] be_beats;
  wire                    be_slot_free;
  wire                    be_issue;
  wire                    be_stop;
  wire                    be_meta;
  // Issue registers: AW and buffer read request of one burst
  reg                     aw_valid_q;
  reg     [          3:0] aw_id_q;
  reg     [   AXI_AW-1:0] aw_addr_q;
  reg     [          7:0] aw_len_q;
  reg                     rq_valid_q;
  reg     [   SLOT_W-1:0] rq_slot_q;
  reg     [   WORD_W-1:0] rq_word_q;
  reg     [   WORD_W-1:0] rq_len_q;
  wire                    aw_fire;
  wire                    rq_fire;
  // W stream
  wire                    wf_ready;
  wire                    ck_pend;
  wire    [      CXW-1:0] ck_ctx;
  wire                    ck_fail;
  // B responses
  wire    [      CXW-1:0] bs_ctx;
  wire                    bs_err;
  // Finish
  reg     [       NC-1:0] fn_req;
  wire    [NC*SLOT_W-1:0] fn_cx_slot;
  wire    [NC*SLOT_W-1:0] fn_cx_ctx;
  wire                    fn_done_fire;
  wire    [      CXW-1:0] fn_ctx_q;

  // ---------------------------------------------------------------- lookup
  // A sector is accepted when the lookup register is free and a context is idle; ds_tt_tag shows
  // its tag in the next cycle and the tag-table fields are captured the cycle after.
  integer                 a;
  always @* begin
    lk_new_one = {NC{1'b0}};
    lk_new_idx = {CXW{1'b0}};
    for (a = NC - 1; a >= 0; a = a - 1) begin
      cx_idle[a] = (cx_st_q[a] == CX_IDLE);
      if (cx_idle[a]) begin
        lk_new_one    = {NC{1'b0}};
        lk_new_one[a] = 1'b1;
        lk_new_idx    = a[CXW-1:0];
      end
    end
  end

  assign lk_any_idle = |cx_idle;
  // A rebuilt sector of the rebuild engine goes ahead of the recovery controller's sectors.
  assign xo_ready = !lk_valid_q && lk_any_idle;
  assign rc_s2h_ready = !lk_valid_q && lk_any_idle && !xo_valid;
  assign lk_acc_xo = xo_valid && xo_ready;
  assign lk_accept = lk_acc_xo || (rc_s2h_valid && rc_s2h_ready);
  assign lk_in_tag = lk_acc_xo ? xo_tag : rc_s2h_tag;
  assign lk_capture = lk_valid_q && lk_age_q;
  assign lk_dead = qm_tt_aborted || lk_abort_q || (qm_abort_valid && (qm_abort_tag == lk_tag_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_q <= 1'b0;
      lk_age_q   <= 1'b0;
      lk_abort_q <= 1'b0;
    end else begin
      if (lk_accept) begin
        lk_valid_q <= 1'b1;
        lk_age_q   <= 1'b0;
        lk_abort_q <= qm_abort_valid && (qm_abort_tag == lk_in_tag);
      end else if (lk_capture) begin
        lk_valid_q <= 1'b0;
        lk_age_q   <= 1'b0;
        lk_abort_q <= 1'b0;
      end else if (lk_valid_q) begin
        lk_age_q   <= 1'b1;
        lk_abort_q <= lk_abort_q || (qm_abort_valid && (qm_abort_tag == lk_tag_q));
      end
    end
  end

  always @(posedge clk) begin
    if (lk_accept) begin
      lk_tag_q  <= lk_in_tag;
      lk_ctx_q  <= lk_acc_xo ? xo_ctx : rc_s2h_ctx;
      lk_slot_q <= lk_acc_xo ? {SLOT_W{1'b0}} : rc_s2h_slot;
      lk_cw_q   <= lk_acc_xo ? xo_cw : rc_s2h_cw;
      lk_rbo_q  <= lk_acc_xo;
    end
  end

  // The lookup port is needed only in the cycle after the acceptance (ds_tt_req).
  assign ds_tt_req = lk_valid_q && !lk_age_q;
  assign ds_tt_tag = lk_tag_q;

  // ---------------------------------------------------------------- contexts
  integer s;
  always @* begin
    for (s = 0; s < NC; s = s + 1) begin
      cx_end[s]    = (cx_st_q[s] == CX_XFER) && cx_idone_q[s] && (cx_bdone_q[s] == cx_issued_q[s])
          && !(ck_pend && (ck_ctx == s[CXW-1:0]));
      cx_st_nxt[s] = cx_st_q[s];
      case (cx_st_q[s])
        CX_IDLE: begin
          if (lk_capture && lk_new_one[s]) begin
            cx_st_nxt[s] = lk_dead ? CX_FIN : CX_QUEUED;
          end
        end
        CX_QUEUED: begin
          if (of_pop && (of_head == s[CXW-1:0])) begin
            cx_st_nxt[s] = CX_XFER;
          end
        end
        CX_XFER: begin
          if (cx_end[s]) begin
            cx_st_nxt[s] = CX_FIN;
          end
        end
        default: begin
          if (fn_done_fire && (fn_ctx_q == s[CXW-1:0])) begin
            cx_st_nxt[s] = CX_IDLE;
          end
        end
      endcase
    end
  end

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NC; i = i + 1) begin
        cx_st_q[i] <= CX_IDLE;
      end
    end else begin
      for (i = 0; i < NC; i = i + 1) begin
        cx_st_q[i] <= cx_st_nxt[i];
      end
    end
  end

  // Flags and counters: cleared at capture; the abort mark is set for a queued or transferring
  // context of the aborted tag.
  integer f;
  always @(posedge clk) begin
    for (f = 0; f < NC; f = f + 1) begin
      if (lk_capture && lk_new_one[f]) begin
        cx_abort_q[f]  <= lk_dead;
        cx_werr_q[f]   <= 1'b0;
        cx_crcerr_q[f] <= 1'b0;
        cx_idone_q[f]  <= 1'b0;
        cx_issued_q[f] <= 4'd0;
        cx_bdone_q[f]  <= 4'd0;
        cx_tag_q[f]    <= lk_tag_q;
        cx_memb_q[f]   <= xr_member_vec[lk_tag_q] && !lk_rbo_q;
        cx_rbo_q[f]    <= lk_rbo_q;
        cx_ctx_q[f]    <= lk_ctx_q;
        cx_slot_q[f]   <= lk_slot_q;
        cx_cwrel_q[f]  <= lk_cw_q - qm_tt_cw_start;
        cx_daddr_q[f]  <= qm_tt_daddr;
        cx_maddr_q[f]  <= qm_tt_maddr;
      end else begin
        if (qm_abort_valid && (qm_abort_tag == cx_tag_q[f])
            && (cx_st_q[f] == CX_QUEUED || cx_st_q[f] == CX_XFER)) begin
          cx_abort_q[f] <= 1'b1;
        end
        if (wm_end && (wm_ctx == f[CXW-1:0])) begin
          cx_bdone_q[f] <= cx_bdone_q[f] + 4'd1;
        end
        if (ds_b_valid && (bs_ctx == f[CXW-1:0])) begin
          cx_bdone_q[f] <= cx_bdone_q[f] + 4'd1;
          if (bs_err) begin
            cx_werr_q[f] <= 1'b1;
          end
        end
        if (ck_fail && (ck_ctx == f[CXW-1:0])) begin
          cx_crcerr_q[f] <= 1'b1;
        end
        if ((be_issue || be_stop) && (be_ctx_q == f[CXW-1:0])) begin
          cx_issued_q[f] <= cx_issued_q[f] + (be_issue ? 4'd1 : 4'd0);
          if (be_stop || (be_issue && be_meta)) begin
            cx_idone_q[f] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- burst engine
  bnf_fifo_sync #(
      .WIDTH(CXW),
      .DEPTH(8)
  ) u_order_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(lk_capture && !lk_dead),
      .wr_ready(of_ready),
      .wr_data (lk_new_idx),
      .rd_valid(of_valid),
      .rd_ready(of_pop),
      .rd_data (of_head),
      .count   (of_count)
  );

  assign of_pop        = (be_ph_q == BE_IDLE) && of_valid;
  assign be_slot_free  = (!aw_valid_q || aw_fire) && (!rq_valid_q || rq_fire) && wf_ready;
  assign be_meta       = (be_ph_q == BE_META);
  assign be_stop       = be_slot_free && (be_ph_q == BE_DATA || be_meta) && cx_abort_q[be_ctx_q];
  assign be_issue      = be_slot_free && (be_ph_q == BE_DATA || be_meta) && !cx_abort_q[be_ctx_q];
  assign be_to4k_bytes = 14'h1000 - {2'b00, be_daddr_q[11:0]};
  assign be_to4k_beats = be_to4k_bytes[LNB+:LW];

  always @* begin
    be_beats = BURST_MAX;
    if (be_left_q < be_beats) begin
      be_beats = be_left_q;
    end
    if (be_to4k_beats < be_beats) begin
      be_beats = be_to4k_beats;
    end
  end

  always @* begin
    be_ph_nxt = be_ph_q;
    case (be_ph_q)
      BE_IDLE: begin
        if (of_valid) begin
          be_ph_nxt = BE_ADDR;
        end
      end
      BE_ADDR: be_ph_nxt = BE_DATA;
      BE_DATA: begin
        if (be_stop) begin
          be_ph_nxt = BE_IDLE;
        end else if (be_issue && (be_left_q == be_beats)) begin
          be_ph_nxt = BE_META;
        end
      end
      default: begin
        if (be_stop || be_issue) begin
          be_ph_nxt = BE_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_ph_q <= BE_IDLE;
    end else begin
      be_ph_q <= be_ph_nxt;
    end
  end

  // Sector addresses from the tag-table fields: shifts and one add each.
  always @(posedge clk) begin
    if (of_pop) begin
      be_ctx_q <= of_head;
    end
    if (be_ph_q == BE_ADDR) begin
      be_daddr_q <= cx_daddr_q[be_ctx_q] + {{(AXI_AW - 14) {1'b0}}, cx_cwrel_q[be_ctx_q], 11'd0};
      be_maddr_q <= cx_maddr_q[be_ctx_q] + {{(AXI_AW - 8) {1'b0}}, cx_cwrel_q[be_ctx_q], 5'd0};
      be_left_q  <= LEFT_INIT;
      be_word_q  <= {WORD_W{1'b0}};
    end else if (be_issue && (be_ph_q == BE_DATA)) begin
      be_daddr_q <= be_daddr_q + {{(AXI_AW - LW - LNB) {1'b0}}, be_beats, {LNB{1'b0}}};
      be_left_q  <= be_left_q - be_beats;
      be_word_q  <= be_word_q + be_beats[WORD_W-1:0];
    end
  end

  // Issue registers: both are loaded together and each clears on its own handshake.
  assign aw_fire = aw_valid_q && ds_aw_ready;
  assign rq_fire = rq_valid_q && (rq_rbo_q ? xo_rreq_ready : ds_rreq_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      rq_valid_q <= 1'b0;
    end else begin
      if (be_issue && !cx_memb_q[be_ctx_q]) begin
        aw_valid_q <= 1'b1;
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end
      if (be_issue) begin
        rq_valid_q <= 1'b1;
      end else if (rq_fire) begin
        rq_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (be_issue) begin
      aw_id_q <= AXID_DMA_WR0 + {1'b0, be_ctx_q};
      aw_addr_q <= be_meta ? be_maddr_q : be_daddr_q;
      aw_len_q <= be_meta ? META_LEN : (be_beats[7:0] - 8'd1);
      rq_slot_q <= cx_rbo_q[be_ctx_q] ? {{(SLOT_W - 3) {1'b0}}, cx_cwrel_q[be_ctx_q]} :
          cx_slot_q[be_ctx_q];
      rq_rbo_q <= cx_rbo_q[be_ctx_q];
      rq_word_q <= be_meta ? WORD_META : be_word_q;
      rq_len_q <= be_meta ? META_LEN_W : (be_beats[WORD_W-1:0] - WORD_ONE);
    end
  end

  assign ds_aw_valid   = aw_valid_q;
  assign ds_aw_id      = aw_id_q;
  assign ds_aw_addr    = aw_addr_q;
  assign ds_aw_len     = aw_len_q;
  assign ds_rreq_valid = rq_valid_q && !rq_rbo_q;
  assign xo_rreq_valid = rq_valid_q && rq_rbo_q;
  assign xo_rreq_ctx   = rq_slot_q;
  assign xo_rreq_word  = rq_word_q;
  assign xo_rreq_len   = rq_len_q;
  assign ds_rreq_slot  = rq_slot_q;
  assign ds_rreq_word  = rq_word_q;
  assign ds_rreq_len   = rq_len_q;

  // ---------------------------------------------------------------- W stream and CRC check
  bnf_dma_s2h_wstr #(
      .AXI_DW(AXI_DW),
      .Z_MAX (Z_MAX),
      .BC_MAX(BC_MAX),
      .CXW   (CXW)
  ) u_wstr (
      .clk          (clk),
      .rst_n        (rst_n),
      .wd_push      (be_issue),
      .wd_ready     (wf_ready),
      .wd_ctx       (be_ctx_q),
      .wd_word      (be_meta ? WORD_META : be_word_q),
      .wd_memb      (cx_memb_q[be_ctx_q]),
      .wd_rbo       (cx_rbo_q[be_ctx_q]),
      .wd_sec       (cx_cwrel_q[be_ctx_q]),
      .ds_rdat_valid(ds_rdat_valid),
      .ds_rdat_ready(ds_rdat_ready),
      .ds_rdat_data (ds_rdat_data),
      .ds_rdat_last (ds_rdat_last),
      .xo_rdat_valid(xo_rdat_valid),
      .xo_rdat_ready(xo_rdat_ready),
      .xo_rdat_data (xo_rdat_data),
      .xo_rdat_last (xo_rdat_last),
      .da_valid     (da_valid),
      .da_sec       (da_sec),
      .da_word      (da_word),
      .da_data      (da_data),
      .wm_end       (wm_end),
      .wm_ctx       (wm_ctx),
      .ds_w_valid   (ds_w_valid),
      .ds_w_ready   (ds_w_ready),
      .ds_w_data    (ds_w_data),
      .ds_w_strb    (ds_w_strb),
      .ds_w_last    (ds_w_last),
      .ck_pend      (ck_pend),
      .ck_ctx       (ck_ctx),
      .ck_fail      (ck_fail)
  );

  // ---------------------------------------------------------------- B responses
  assign ds_b_ready = 1'b1;
  assign bs_ctx     = ds_b_id[CXW-1:0] - AXID_DMA_WR0[CXW-1:0];
  assign bs_err     = ds_b_resp[1];

  // ---------------------------------------------------------------- finish: free, then report
  integer p;
  always @* begin
    for (p = 0; p < NC; p = p + 1) begin
      fn_req[p] = (cx_st_q[p] == CX_FIN);
    end
  end

  genvar gk;
  generate
    for (gk = 0; gk < NC; gk = gk + 1) begin : g_fin
      assign fn_cx_slot[gk*SLOT_W+:SLOT_W] = cx_slot_q[gk];
      assign fn_cx_ctx[gk*SLOT_W+:SLOT_W]  = cx_ctx_q[gk];
    end
  endgenerate

  bnf_dma_s2h_fin #(
      .NC    (NC),
      .CXW   (CXW),
      .SLOT_W(SLOT_W)
  ) u_fin (
      .clk           (clk),
      .rst_n         (rst_n),
      .fn_req        (fn_req),
      .cx_abort      (cx_abort_q),
      .cx_werr       (cx_werr_q),
      .cx_crcerr     (cx_crcerr_q),
      .cx_slot       (fn_cx_slot),
      .cx_ctx        (fn_cx_ctx),
      .ds_free_valid (fn_free_valid),
      .ds_free_ready (fn_free_ready),
      .ds_free_slot  (ds_free_slot),
      .ds_done_valid (fn_done_valid),
      .ds_done_ready (fn_done_ready),
      .ds_done_ctx   (fn_done_ctx),
      .ds_done_status(fn_done_status),
      .fn_done       (fn_done_fire),
      .fn_ctx        (fn_ctx_q)
  );

  // A rebuilt sector holds no slot and reports to the rebuild engine.
  assign ds_free_valid  = fn_free_valid && !cx_rbo_q[fn_ctx_q];
  assign fn_free_ready  = cx_rbo_q[fn_ctx_q] || ds_free_ready;
  assign ds_done_valid  = fn_done_valid && !cx_rbo_q[fn_ctx_q];
  assign xo_done_valid  = fn_done_valid && cx_rbo_q[fn_ctx_q];
  assign fn_done_ready  = cx_rbo_q[fn_ctx_q] ? xo_done_ready : ds_done_ready;
  assign ds_done_ctx    = fn_done_ctx;
  assign ds_done_status = fn_done_status;
  assign xo_done_ctx    = fn_done_ctx;
  assign xo_done_status = fn_done_status;

  // FIFO status outputs that only the checker uses (the FIFO is sized never to fill).
  wire ds_unused;
  assign ds_unused = ^{ds_b_resp[0], ds_b_id[3], be_to4k_bytes, of_ready, of_count};

endmodule
