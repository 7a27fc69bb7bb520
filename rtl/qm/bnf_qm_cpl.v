// bnf_qm_cpl: completion writer of the queue manager.
//
// Function: takes completed tags from the completion queue in completion order, reads their
//   tag-table fields and piece records, and writes each 16-byte entry (the Interfaces page,
//   section Completion entry) at cq_base + 16 * tail through the qc write requester (ID 4). The
//   phase bit starts at 1 and inverts when the tail wraps. A full ring (tail + 1 = head) or a
//   size below 2 holds the entry; it takes the tail and phase of its issue cycle (so one held
//   across a ring reset goes to the new tail with the new phase), and its tag is then freed. A
//   failed command (status not OK) writes one error-log record; a write response with
//   SLVERR/DECERR counts the entry as lost (sts_cq_lost, saturating), raises ev_cpl_wr_err and
//   logs the entry's record again with the lost flag (bit 86); the OKAY response of the write
//   that carries the phase bit raises ev_cmpl, the completion-written event of the coalescing.
//   A member read of the rebuild engine (xr_member_vec) writes no entry and no log record: its
//   status and word 1 go to the engine (mc_*) and its tag is freed in READ. The rebuild read
//   (xr_rb_vec) completes REBUILT where its record says OK, with the engine's failing member
//   index (xr_midx; FFh when ABORTED) in word 3 [23:16] and record [95:88]; its issue is
//   signalled to the engine (rc_taken).
// Ordering: the phase bit becomes visible last. At a 128-bit port the entry is one beat. At a
//   64-bit port words 2-3 go first (one beat at +8) and words 0-1 with the phase bit only after
//   that write's OKAY response; an error on the first write drops the second (entry lost).
// Pipeline: IDLE (pop a tag, read) -> READ (entry built) -> ISSUE (wait for ring space, an
//   outstanding slot and the log) -> SEND (AW and W) -> IDLE, or at 64 bits -> WAIT (response of
//   words 2-3) -> SEND (words 0-1) -> IDLE; up to CPL_OUTST writes await their responses.
// Handshakes: qc AW and W from registers; qc_b_ready is the log queue's room (a lost entry
//   always finds room for its record); qm_log_* from the log queue head.
`include "bnf_assert.vh"

module bnf_qm_cpl #(
    parameter integer NUM_TAGS = 64,
    parameter integer AXI_DW   = 128,
    parameter integer AXI_AW   = 48,
    parameter integer AXI_IDW  = 4
) (
    // clock and reset
    input  wire                        clk,
    input  wire                        rst_n,
    // completion ring (base bits above AXI_AW and below 16-byte alignment are ignored)
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                63:0] cfg_cq_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                15:0] cfg_cq_size,
    input  wire [                15:0] cfg_cq_head,
    output wire [                15:0] sts_cq_tail,
    output wire                        sts_cq_phase,
    output wire [                14:0] sts_cq_lost,
    // completion queue
    input  wire                        cq_valid,
    output wire                        cq_ready,
    input  wire [$clog2(NUM_TAGS)-1:0] cq_tag,
    // tag-table and piece-record reads (one cycle latency)
    output wire                        cr_en,
    output wire [$clog2(NUM_TAGS)-1:0] cr_tag,
    input  wire [                15:0] cr_cid,
    input  wire [                 1:0] cr_ring,
    input  wire [                15:0] cr_slot,
    input  wire [                15:0] cr_head,
    input  wire [                19:0] cr_row,
    input  wire [                 7:0] cr_die,
    input  wire [                 7:0] pr_status,
    input  wire [                31:0] pr_word1,
    input  wire [                 7:0] pr_mask,
    input  wire                        pr_is_read,
    input  wire [        NUM_TAGS-1:0] ab_aborted,
    // rebuild engine: member and rebuild tags, member completions, rebuild entry issued
    input  wire [        NUM_TAGS-1:0] xr_member_vec,
    input  wire [        NUM_TAGS-1:0] xr_rb_vec,
    input  wire [                 7:0] xr_midx,
    output reg                         mc_valid,
    output reg  [$clog2(NUM_TAGS)-1:0] mc_tag,
    output reg  [                 7:0] mc_status,
    output reg  [                31:0] mc_word1,
    output reg                         rc_taken,
    output reg  [                 7:0] rc_status,
    // tag free (fr_member: the tag of a member read of the rebuild engine)
    output reg                         fr_valid,
    output reg  [$clog2(NUM_TAGS)-1:0] fr_tag,
    output reg  [                 1:0] fr_ring,
    output reg                         fr_member,
    // qc write requester
    output reg                         qc_aw_valid,
    input  wire                        qc_aw_ready,
    output wire [         AXI_IDW-1:0] qc_aw_id,
    output reg  [          AXI_AW-1:0] qc_aw_addr,
    output wire [                 7:0] qc_aw_len,
    output reg                         qc_w_valid,
    input  wire                        qc_w_ready,
    output wire [          AXI_DW-1:0] qc_w_data,
    output wire [        AXI_DW/8-1:0] qc_w_strb,
    output wire                        qc_w_last,
    input  wire                        qc_b_valid,
    output wire                        qc_b_ready,
    // The ID is this requester's own and every response is OKAY or an error: id and resp[0]
    // are checked by the bound checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         AXI_IDW-1:0] qc_b_id,
    input  wire [                 1:0] qc_b_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    // events and error log
    output reg                         ev_cmpl,
    output reg                         ev_cpl_wr_err,
    output wire                        qm_log_valid,
    input  wire                        qm_log_ready,
    output wire [               127:0] qm_log_data
);

  `include "bnf_defs.vh"

  localparam integer TAG_W = $clog2(NUM_TAGS);
  // A 64-bit port writes the entry in two single-beat writes, phase half last.
  localparam integer SPLIT = (AXI_DW == 64) ? 1 : 0;
  localparam integer REC_W = 96;
  localparam integer OB_W = REC_W + 1;
  localparam integer CPL_OUTST = 8;
  localparam integer LOG_DEPTH = 4;
  localparam integer REC_LOST = 86;
  // Phase bit of the entry (word 0 [24]).
  localparam integer ENT_PHASE = 24;
  localparam [14:0] LOST_SAT = 15'h7FFF;
  // States
  localparam [2:0] CW_IDLE = 3'd0;
  localparam [2:0] CW_READ = 3'd1;
  localparam [2:0] CW_ISSUE = 3'd2;
  localparam [2:0] CW_SEND = 3'd3;
  localparam [2:0] CW_WAIT = 3'd4;

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && NUM_TAGS <= 256 && (1 << TAG_W) == NUM_TAGS)
  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_aw, AXI_AW >= 32 && AXI_AW <= 64)

  reg  [       2:0] cw_state_q;
  reg  [       2:0] cw_state_nxt;
  reg  [ TAG_W-1:0] cw_tag_q;
  reg  [     127:0] cw_entry_q;
  reg  [ REC_W-1:0] cw_rec_q;
  reg               cw_fail_q;
  reg               cw_rb_q;
  reg  [       7:0] cw_st_q;
  wire              cw_member;
  wire              cw_is_rb;
  wire [       7:0] cw_midx;
  reg  [       1:0] cw_ring_q;
  reg  [      15:0] cw_tail_q;
  reg               cw_phase_q;
  reg  [      15:0] cw_tail_inc_q;
  reg               cw_full_q;
  reg               cw_ring_on_q;
  reg  [AXI_AW-5:0] cw_addr_q;
  reg  [      14:0] cw_lost_q;
  // The write in SEND carries the phase bit (always at 128 bits; the second write at 64).
  reg               cw_final_q;
  wire              cw_issue;
  wire              cw_second;
  wire              cw_b_first;
  wire              cw_send_done;
  wire              cw_ring_on;

  // ---------------------------------------------------------------------------------------------
  // Ring position: the next tail, the full flag and the entry address, registered every cycle
  // (the tail moves at most once per entry, and an entry spends two cycles before ISSUE). The
  // full flag uses the next tail of the cycle before, computed with that cycle's size: it counts
  // the ring as full unless its size has been at least 2 for two cycles, so that a size raised
  // from below 2 (the tail's wrap point changes) is never judged with the old wrap point; ISSUE
  // also checks the size of its own cycle, so no entry issues once the size drops below 2.
  // ---------------------------------------------------------------------------------------------
  assign cw_ring_on = (cfg_cq_size >= 16'd2);

  always @(posedge clk) begin
    cw_tail_inc_q <= (cw_tail_q + 16'd1 == cfg_cq_size) ? 16'd0 : cw_tail_q + 16'd1;
    cw_addr_q     <= cfg_cq_base[AXI_AW-1:4] + {{(AXI_AW - 20) {1'b0}}, cw_tail_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_ring_on_q <= 1'b0;
      cw_full_q    <= 1'b1;
    end else begin
      cw_ring_on_q <= cw_ring_on;
      cw_full_q    <= !cw_ring_on || !cw_ring_on_q || (cw_tail_inc_q == cfg_cq_head);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outstanding entries and the log queue
  // ---------------------------------------------------------------------------------------------
  wire                       ob_wr_valid;
  wire                       ob_wr_ready;
  wire [           OB_W-1:0] ob_wr_data;
  // A write response always has its outstanding entry (checker).
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       ob_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           OB_W-1:0] ob_rd_data;
  wire                       ob_rd_final;
  wire                       lq_wr_valid;
  wire                       lq_wr_ready;
  wire [          REC_W-1:0] lq_wr_data;
  wire [          REC_W-1:0] lq_rd_data;
  wire                       b_fire;
  wire                       b_err;
  wire                       b_log;
  wire                       cw_log;

  // Occupancies are not needed: the handshakes carry full and empty.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(CPL_OUTST):0] ob_count;
  wire [$clog2(LOG_DEPTH):0] lq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign qc_b_ready = lq_wr_ready;
  assign b_fire = qc_b_valid && qc_b_ready;
  assign b_err = qc_b_resp[1];
  assign b_log = b_fire && b_err;
  // A failed entry logs when it issues; a lost-entry record in the same cycle goes first.
  assign cw_log = cw_issue && cw_fail_q;
  assign lq_wr_valid = b_log || cw_log;
  assign lq_wr_data = b_log ? (ob_rd_data[REC_W-1:0] | ({{(REC_W - 1) {1'b0}}, 1'b1} << REC_LOST)) :
      cw_rec_q;
  // Each write in flight: {carries the phase bit, log record}.
  assign ob_wr_valid = cw_issue || cw_second;
  assign ob_wr_data = {(SPLIT == 0) || cw_second, cw_rec_q};
  assign ob_rd_final = ob_rd_data[REC_W];

  bnf_fifo_sync #(
      .WIDTH(OB_W),
      .DEPTH(CPL_OUTST)
  ) u_outst (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ob_wr_valid),
      .wr_ready(ob_wr_ready),
      .wr_data (ob_wr_data),
      .rd_valid(ob_rd_valid),
      .rd_ready(b_fire),
      .rd_data (ob_rd_data),
      .count   (ob_count)
  );

  bnf_fifo_sync #(
      .WIDTH(REC_W),
      .DEPTH(LOG_DEPTH)
  ) u_logq (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(lq_wr_valid),
      .wr_ready(lq_wr_ready),
      .wr_data (lq_wr_data),
      .rd_valid(qm_log_valid),
      .rd_ready(qm_log_ready),
      .rd_data (lq_rd_data),
      .count   (lq_count)
  );

  // The register file fills the time stamp [127:96].
  assign qm_log_data = {32'd0, lq_rd_data};

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------
  // ISSUE needs ring space, an outstanding slot and, for a failed entry, room in the log queue
  // that no lost-entry record takes in this cycle.
  assign cw_issue     = (cw_state_q == CW_ISSUE) && cw_ring_on && !cw_full_q && ob_wr_ready &&
      (!cw_fail_q || (lq_wr_ready && !b_log));
  assign cw_send_done = (cw_state_q == CW_SEND) && (!qc_aw_valid || qc_aw_ready) &&
      (!qc_w_valid || qc_w_ready);
  // In WAIT the write of words 2-3 is the only outstanding one without the phase bit, and the
  // youngest: its response comes after those of the earlier entries. OKAY starts the write of
  // words 0-1 in the same cycle (the outstanding queue then holds no other entry).
  assign cw_b_first = (cw_state_q == CW_WAIT) && b_fire && !ob_rd_final;
  assign cw_second = cw_b_first && !b_err;
  assign cq_ready = (cw_state_q == CW_IDLE);
  assign cr_en = (cw_state_q == CW_IDLE) && cq_valid;
  assign cr_tag = cq_tag;

  always @* begin
    cw_state_nxt = cw_state_q;
    case (cw_state_q)
      CW_IDLE: begin
        if (cq_valid) begin
          cw_state_nxt = CW_READ;
        end
      end
      CW_READ: cw_state_nxt = cw_member ? CW_IDLE : CW_ISSUE;
      CW_ISSUE: begin
        if (cw_issue) begin
          cw_state_nxt = CW_SEND;
        end
      end
      CW_SEND: begin
        if (cw_send_done) begin
          cw_state_nxt = cw_final_q ? CW_IDLE : CW_WAIT;
        end
      end
      default: begin
        if (cw_second) begin
          cw_state_nxt = CW_SEND;
        end else if (cw_b_first) begin
          cw_state_nxt = CW_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_state_q <= CW_IDLE;
    end else begin
      cw_state_q <= cw_state_nxt;
    end
  end

  // Entry and log record, built when the fields arrive (READ). The phase bit is ring state: it
  // is written at issue from the phase of the tail the entry goes to, since a ring reset while
  // the entry waits in ISSUE moves the tail and resets the phase.
  wire [ 7:0] cw_status;
  wire [31:0] cw_word0;
  wire [31:0] cw_word2;
  wire [31:0] cw_word3;
  wire [ 7:0] cw_tag8;
  wire [ 5:0] cw_sum_iter;
  wire [ 2:0] cw_sum_tier;
  wire [ 3:0] cw_sum_retry;
  wire        cw_sum_crc;
  wire        cw_sum_bch;

  assign cw_member = xr_member_vec[cw_tag_q];
  assign cw_is_rb = xr_rb_vec[cw_tag_q];
  assign cw_status = ab_aborted[cw_tag_q] ? ST_ABORTED :
      ((cw_is_rb && pr_status == ST_OK) ? ST_REBUILT : pr_status);
  assign cw_midx = !cw_is_rb ? 8'h00 : ((cw_status == ST_ABORTED) ? 8'hFF : xr_midx);
  assign cw_tag8 = {{(8 - TAG_W) {1'b0}}, cw_tag_q};
  assign cw_word0 = {5'd0, cr_ring, 1'b0, cw_status, cr_cid};
  assign cw_word2 = {pr_mask, cw_tag8, cr_slot};
  assign cw_word3 = {8'd0, cw_midx, cr_head};
  // Decode history of a read (word 1 holds result data for other commands).
  assign cw_sum_iter = pr_is_read ? pr_word1[5:0] : 6'd0;
  assign cw_sum_tier = pr_is_read ? pr_word1[8:6] : 3'd0;
  assign cw_sum_retry = pr_is_read ? pr_word1[12:9] : 4'd0;
  assign cw_sum_crc = pr_is_read && pr_word1[15];
  assign cw_sum_bch = pr_is_read && pr_word1[13];

  always @(posedge clk) begin
    if (cr_en) begin
      cw_tag_q <= cq_tag;
    end
    if (cw_state_q == CW_READ) begin
      cw_entry_q <= {cw_word3, cw_word2, pr_word1, cw_word0};
    end else if (cw_issue) begin
      cw_entry_q[ENT_PHASE] <= cw_phase_q;
    end
    if (cw_state_q == CW_READ) begin
      cw_ring_q <= cr_ring;
      cw_fail_q <= (cw_status != ST_OK) && (cw_status != ST_REBUILT);
      cw_rb_q <= cw_is_rb;
      cw_st_q <= cw_status;
      // Record [95:0]: cid, status, tag, row, die, ring, failed mask, highest tier, retry
      // steps, most iterations, CRC flag, BCH flag [87], failing member index of a rebuild read
      // [95:88] (the Registers page, section Error log); bit 86 is the lost flag, set on a write
      // error.
      cw_rec_q <= {
        cw_midx,
        cw_sum_bch,
        1'b0,
        cw_sum_crc,
        cw_sum_iter,
        cw_sum_retry,
        cw_sum_tier,
        pr_mask,
        2'd0,
        cr_ring,
        cr_die,
        cr_row,
        cw_tag8,
        cw_status,
        cr_cid
      };
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ring tail, phase, AXI write and tag free
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_tail_q  <= 16'd0;
      cw_phase_q <= 1'b1;
    end else if (cfg_cq_size == 16'd0) begin
      cw_tail_q  <= 16'd0;
      cw_phase_q <= 1'b1;
    end else if (cw_issue) begin
      cw_tail_q <= cw_tail_inc_q;
      if (cw_tail_inc_q == 16'd0) begin
        cw_phase_q <= !cw_phase_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_aw_valid <= 1'b0;
      qc_w_valid  <= 1'b0;
      cw_final_q  <= 1'b0;
      fr_valid    <= 1'b0;
      fr_member   <= 1'b0;
      mc_valid    <= 1'b0;
      rc_taken    <= 1'b0;
    end else begin
      mc_valid <= (cw_state_q == CW_READ) && cw_member;
      rc_taken <= cw_issue && cw_rb_q;
      if (cw_issue || cw_second) begin
        qc_aw_valid <= 1'b1;
        qc_w_valid  <= 1'b1;
        cw_final_q  <= (SPLIT == 0) || cw_second;
      end else begin
        if (qc_aw_ready) begin
          qc_aw_valid <= 1'b0;
        end
        if (qc_w_ready) begin
          qc_w_valid <= 1'b0;
        end
      end
      fr_valid  <= cw_issue || ((cw_state_q == CW_READ) && cw_member);
      fr_member <= (cw_state_q == CW_READ) && cw_member;
    end
  end

  // The first write of a split entry goes to +8 (words 2-3), the second to the entry itself.
  always @(posedge clk) begin
    if ((cw_state_q == CW_READ) && cw_member) begin
      fr_tag    <= cw_tag_q;
      fr_ring   <= cr_ring;
      mc_tag    <= cw_tag_q;
      mc_status <= cw_status;
      mc_word1  <= pr_word1;
    end
    if (cw_issue) begin
      rc_status <= cw_st_q;
    end
    if (cw_issue) begin
      qc_aw_addr <= {cw_addr_q, (SPLIT != 0), 3'd0};
      fr_tag     <= cw_tag_q;
      fr_ring    <= cw_ring_q;
    end else if (cw_second) begin
      qc_aw_addr <= {qc_aw_addr[AXI_AW-1:4], 4'd0};
    end
  end

  // Every write is one beat: the whole entry at 128 bits, one half at 64.
  assign qc_aw_id = AXID_CPL[AXI_IDW-1:0];
  assign qc_aw_len = 8'd0;
  assign qc_w_data = (SPLIT != 0 && !cw_final_q) ? cw_entry_q[127-:AXI_DW] : cw_entry_q[AXI_DW-1:0];
  assign qc_w_strb = {(AXI_DW / 8) {1'b1}};
  assign qc_w_last = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_cmpl       <= 1'b0;
      ev_cpl_wr_err <= 1'b0;
      cw_lost_q     <= 15'd0;
    end else begin
      ev_cmpl       <= b_fire && !b_err && ob_rd_final;
      ev_cpl_wr_err <= b_log;
      if (b_log && cw_lost_q != LOST_SAT) begin
        cw_lost_q <= cw_lost_q + 15'd1;
      end
    end
  end

  assign sts_cq_tail  = cw_tail_q;
  assign sts_cq_phase = cw_phase_q;
  assign sts_cq_lost  = cw_lost_q;

endmodule
