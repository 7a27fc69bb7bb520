// bnf_qm_piece: per-tag piece tracking, status precedence and read summary.
//
// Function: every tag allocation starts a record (tw_*: expected codeword reports, initial
//   status; invalid and fetch-error descriptors complete at once). A command completes once its
//   array operation (sd_done_*) and, for a read, each of its codewords (rc_cw_*) have reported,
//   or when the dispatch drops it as aborted (fc_*). A read whose sd_done status is not OK
//   completes on sd_done alone with every codeword failed: no codeword of it reached the
//   recovery controller. The status keeps the first failure in the order of the Interfaces page,
//   section Status codes; a read accumulates its summary (most iterations,
//   highest tier, most retry steps, CRC-mismatch and BCH flags, saturating flip count) and failed
//   codeword mask; other commands keep the sd_done data word. A completing tag goes to the
//   completion queue (cq_*). Error events (ev_*) and per-die counter events (qm_cnt_*) follow
//   the reported statuses.
// Pipeline: P0 arbitrates one event per cycle (allocation first, then forced completions, array
//   results, codeword reports); P1 reads the tag's record (64-to-1 multiplexers), taking P2's new
//   values instead when P2 holds the same tag (back-to-back events of one tag); P2 computes and
//   writes the record. An event of a tag that is not open (a stray report) changes nothing.
// Handshakes: fc_*, sd_done_*, rc_cw_* valid/ready (ready = granted); tw_valid is a pulse that
//   is always granted; cq_* valid/ready (the queue holds every tag, so it never fills).
`include "bnf_assert.vh"

module bnf_qm_piece #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64
) (
    // clock and reset
    input  wire                                           clk,
    input  wire                                           rst_n,
    // allocation
    input  wire                                           tw_valid,
    input  wire [                   $clog2(NUM_TAGS)-1:0] tw_tag,
    input  wire [                                    7:0] tw_status,
    input  wire                                           tw_immediate,
    input  wire [                                    3:0] tw_cw_expect,
    // forced completion from the dispatch
    input  wire                                           fc_valid,
    output wire                                           fc_ready,
    input  wire [                   $clog2(NUM_TAGS)-1:0] fc_tag,
    // array operation done (die scheduler)
    input  wire                                           sd_done_valid,
    output wire                                           sd_done_ready,
    input  wire [                   $clog2(NUM_TAGS)-1:0] sd_done_tag,
    input  wire [                                    7:0] sd_done_status,
    input  wire [                                   31:0] sd_done_data,
    // codeword report (recovery controller)
    input  wire                                           rc_cw_valid,
    output wire                                           rc_cw_ready,
    input  wire [                   $clog2(NUM_TAGS)-1:0] rc_cw_tag,
    input  wire [                                    2:0] rc_cw_cw,
    input  wire [                                    7:0] rc_cw_status,
    input  wire [                                    2:0] rc_cw_tier,
    input  wire [                                    5:0] rc_cw_iter,
    input  wire [                                   15:0] rc_cw_flips,
    input  wire [                                    3:0] rc_cw_retry,
    input  wire                                           rc_cw_crc_err,
    // the codeword was corrected by the outer BCH code
    input  wire                                           rc_cw_bch,
    // the rebuild engine's own tag: its reports count on no die (the members' reports do)
    input  wire [                           NUM_TAGS-1:0] xr_rb_vec,
    // tag-table flops
    input  wire [                         NUM_TAGS*3-1:0] tt_cws_vec,
    input  wire [NUM_TAGS*$clog2(NUM_CH*DIES_PER_CH)-1:0] tt_die_vec,
    // open tags and the completing tag
    output wire [                           NUM_TAGS-1:0] pc_open,
    output wire                                           pc_done_valid,
    output wire [                   $clog2(NUM_TAGS)-1:0] pc_done_tag,
    // completion queue
    output wire                                           cq_valid,
    input  wire                                           cq_ready,
    output wire [                   $clog2(NUM_TAGS)-1:0] cq_tag,
    // record read by the completion writer (one cycle latency)
    input  wire                                           pr_en,
    input  wire [                   $clog2(NUM_TAGS)-1:0] pr_tag,
    output reg  [                                    7:0] pr_status,
    output reg  [                                   31:0] pr_word1,
    output reg  [                                    7:0] pr_mask,
    output reg                                            pr_is_read,
    // error events and per-die counters
    output reg                                            ev_fetch_err,
    output reg                                            ev_invalid,
    output reg                                            ev_host_rd_err,
    output reg                                            ev_host_wr_err,
    output reg                                            ev_uncorr,
    output reg                                            ev_pe_fail,
    output reg                                            ev_timeout,
    output reg                                            ev_die_offline,
    output reg                                            ev_wcrc_err,
    output reg                                            qm_cnt_valid,
    output reg  [         $clog2(NUM_CH*DIES_PER_CH)-1:0] qm_cnt_die,
    output reg  [                                    1:0] qm_cnt_kind
);

  `include "bnf_defs.vh"

  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DIE_W = $clog2(NUM_CH * DIES_PER_CH);
  // Event types
  localparam [1:0] EV_INIT = 2'd0;
  localparam [1:0] EV_FORCE = 2'd1;
  localparam [1:0] EV_OPDONE = 2'd2;
  localparam [1:0] EV_CW = 2'd3;
  // Per-die counter kinds (DIE_ERR byte lanes)
  localparam [1:0] CNT_PROG_FAIL = 2'd0;
  localparam [1:0] CNT_ERASE_FAIL = 2'd1;
  localparam [1:0] CNT_UNCORR = 2'd2;
  localparam [1:0] CNT_TIMEOUT = 2'd3;
  // Read summary fields of completion word 1
  localparam integer SM_ITER_LSB = 0;
  localparam integer SM_TIER_LSB = 6;
  localparam integer SM_RETRY_LSB = 9;
  localparam integer SM_BCH = 13;
  localparam integer SM_CRC = 15;
  localparam integer SM_FLIPS_LSB = 16;

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && (1 << TAG_W) == NUM_TAGS)
  `BNF_ELAB_CHECK(g_chk_dies, NUM_CH * DIES_PER_CH >= 2)

  // Precedence rank of a status: the higher rank is kept (the Interfaces page, Status codes).
  function automatic [3:0] f_rank(input [7:0] st);
    begin
      case (st)
        ST_ABORTED: f_rank = 4'd11;
        ST_FETCH_ERR: f_rank = 4'd10;
        ST_INVALID: f_rank = 4'd9;
        ST_DIE_OFFLINE: f_rank = 4'd8;
        ST_TIMEOUT: f_rank = 4'd7;
        ST_INT_DATA_ERR: f_rank = 4'd6;
        ST_PROG_FAIL: f_rank = 4'd5;
        ST_ERASE_FAIL: f_rank = 4'd4;
        ST_HOST_RD_ERR: f_rank = 4'd3;
        ST_HOST_WR_ERR: f_rank = 4'd2;
        ST_OK: f_rank = 4'd0;
        default: f_rank = 4'd1;  // UNCORR and unknown codes: the lowest failure
      endcase
    end
  endfunction

  function automatic [7:0] f_merge(input [7:0] cur, input [7:0] ev);
    begin
      f_merge = (f_rank(ev) > f_rank(cur)) ? ev : cur;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per-tag records
  // ---------------------------------------------------------------------------------------------
  reg  [   NUM_TAGS-1:0] pc_open_q;
  reg  [   NUM_TAGS-1:0] pc_opdone_q;
  reg  [ NUM_TAGS*4-1:0] pc_cwcnt_q;
  reg  [ NUM_TAGS*4-1:0] pc_cwexp_q;
  reg  [ NUM_TAGS*8-1:0] pc_status_q;
  reg  [NUM_TAGS*32-1:0] pc_word1_q;
  reg  [ NUM_TAGS*8-1:0] pc_mask_q;

  // ---------------------------------------------------------------------------------------------
  // P0: arbitration
  // ---------------------------------------------------------------------------------------------
  wire [            3:0] p0_req;
  wire [            3:0] p0_gnt;
  wire [            1:0] p0_gnt_idx;
  wire                   p0_fire;

  assign p0_req        = {rc_cw_valid, sd_done_valid, fc_valid, tw_valid};
  assign p0_fire       = |p0_req;
  assign fc_ready      = p0_gnt[EV_FORCE];
  assign sd_done_ready = p0_gnt[EV_OPDONE];
  assign rc_cw_ready   = p0_gnt[EV_CW];

  bnf_arb_prio #(
      .N(4)
  ) u_arb (
      .req    (p0_req),
      .gnt    (p0_gnt),
      .gnt_idx(p0_gnt_idx)
  );

  reg             p1_vld_q;
  reg [      1:0] p1_type_q;
  reg [TAG_W-1:0] p1_tag_q;
  reg [      7:0] p1_status_q;
  reg [     31:0] p1_data_q;
  reg [      2:0] p1_cw_q;
  reg [      2:0] p1_tier_q;
  reg [      5:0] p1_iter_q;
  reg [     15:0] p1_flips_q;
  reg [      3:0] p1_retry_q;
  reg             p1_crc_q;
  reg             p1_bch_q;
  reg             p1_imm_q;
  reg [      3:0] p1_cwexp_q;
  reg [TAG_W-1:0] p0_tag;
  reg [      7:0] p0_status;

  always @* begin
    case (p0_gnt_idx)
      EV_INIT: begin
        p0_tag    = tw_tag;
        p0_status = tw_status;
      end
      EV_FORCE: begin
        p0_tag    = fc_tag;
        p0_status = ST_ABORTED;
      end
      EV_OPDONE: begin
        p0_tag    = sd_done_tag;
        p0_status = sd_done_status;
      end
      default: begin
        p0_tag    = rc_cw_tag;
        p0_status = rc_cw_status;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_vld_q <= 1'b0;
    end else begin
      p1_vld_q <= p0_fire;
    end
  end

  always @(posedge clk) begin
    if (p0_fire) begin
      p1_type_q   <= p0_gnt_idx;
      p1_tag_q    <= p0_tag;
      p1_status_q <= p0_status;
      p1_data_q   <= sd_done_data;
      p1_cw_q     <= rc_cw_cw;
      p1_tier_q   <= rc_cw_tier;
      p1_iter_q   <= rc_cw_iter;
      p1_flips_q  <= rc_cw_flips;
      p1_retry_q  <= rc_cw_retry;
      p1_crc_q    <= rc_cw_crc_err;
      p1_bch_q    <= rc_cw_bch;
      p1_imm_q    <= tw_immediate;
      p1_cwexp_q  <= tw_cw_expect;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P1: record read with forwarding from P2
  // ---------------------------------------------------------------------------------------------
  reg              p2_vld_q;
  reg  [      1:0] p2_type_q;
  reg  [TAG_W-1:0] p2_tag_q;
  reg  [      7:0] p2_status_q;
  reg  [     31:0] p2_data_q;
  reg  [      2:0] p2_cw_q;
  reg  [      2:0] p2_tier_q;
  reg  [      5:0] p2_iter_q;
  reg  [     15:0] p2_flips_q;
  reg  [      3:0] p2_retry_q;
  reg              p2_crc_q;
  reg              p2_bch_q;
  reg              p2_imm_q;
  reg  [      3:0] p2_cwexp_q;
  reg              p2_cur_open_q;
  reg              p2_cur_opdone_q;
  reg  [      3:0] p2_cur_cwcnt_q;
  reg  [      3:0] p2_cur_cwexp_q;
  reg  [      7:0] p2_cur_status_q;
  reg  [     31:0] p2_cur_word1_q;
  reg  [      7:0] p2_cur_mask_q;
  reg  [      2:0] p2_cws_q;
  reg  [DIE_W-1:0] p2_die_q;

  // P2 results (below), forwarded when P1 and P2 hold the same tag.
  reg              n_open;
  reg              n_opdone;
  reg  [      3:0] n_cwcnt;
  reg  [      3:0] n_cwexp;
  reg  [      7:0] n_status;
  reg  [     31:0] n_word1;
  reg  [      7:0] n_mask;
  reg              n_complete;
  wire             p2_apply;
  wire             p1_fwd;

  assign p1_fwd = p2_vld_q && (p2_tag_q == p1_tag_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_vld_q <= 1'b0;
    end else begin
      p2_vld_q <= p1_vld_q;
    end
  end

  always @(posedge clk) begin
    if (p1_vld_q) begin
      p2_type_q   <= p1_type_q;
      p2_tag_q    <= p1_tag_q;
      p2_status_q <= p1_status_q;
      p2_data_q   <= p1_data_q;
      p2_cw_q     <= p1_cw_q;
      p2_tier_q   <= p1_tier_q;
      p2_iter_q   <= p1_iter_q;
      p2_flips_q  <= p1_flips_q;
      p2_retry_q  <= p1_retry_q;
      p2_crc_q    <= p1_crc_q;
      p2_bch_q    <= p1_bch_q;
      p2_imm_q    <= p1_imm_q;
      p2_cwexp_q  <= p1_cwexp_q;
      p2_cws_q    <= tt_cws_vec[p1_tag_q*3+:3];
      p2_die_q    <= tt_die_vec[p1_tag_q*DIE_W+:DIE_W];
      if (p1_fwd) begin
        p2_cur_open_q   <= p2_apply ? n_open : p2_cur_open_q;
        p2_cur_opdone_q <= p2_apply ? n_opdone : p2_cur_opdone_q;
        p2_cur_cwcnt_q  <= p2_apply ? n_cwcnt : p2_cur_cwcnt_q;
        p2_cur_cwexp_q  <= p2_apply ? n_cwexp : p2_cur_cwexp_q;
        p2_cur_status_q <= p2_apply ? n_status : p2_cur_status_q;
        p2_cur_word1_q  <= p2_apply ? n_word1 : p2_cur_word1_q;
        p2_cur_mask_q   <= p2_apply ? n_mask : p2_cur_mask_q;
      end else begin
        p2_cur_open_q   <= pc_open_q[p1_tag_q];
        p2_cur_opdone_q <= pc_opdone_q[p1_tag_q];
        p2_cur_cwcnt_q  <= pc_cwcnt_q[p1_tag_q*4+:4];
        p2_cur_cwexp_q  <= pc_cwexp_q[p1_tag_q*4+:4];
        p2_cur_status_q <= pc_status_q[p1_tag_q*8+:8];
        p2_cur_word1_q  <= pc_word1_q[p1_tag_q*32+:32];
        p2_cur_mask_q   <= pc_mask_q[p1_tag_q*8+:8];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P2: new record
  // ---------------------------------------------------------------------------------------------
  wire [ 3:0] p2_cwcnt_inc;
  wire [ 2:0] p2_cw_idx;
  wire [ 7:0] p2_cw_bit;
  wire [16:0] p2_flips_sum;
  wire [31:0] p2_summary;
  wire [ 2:0] p2_cur_tier;
  wire        p2_is_read;
  wire        p2_rd_nodata;
  wire [ 7:0] p2_all_mask;

  assign p2_apply = p2_vld_q && (p2_type_q == EV_INIT || p2_cur_open_q);
  assign p2_cwcnt_inc = p2_cur_cwcnt_q + 4'd1;
  // Bit i of the failed mask is the command's i-th codeword (page codeword - cw_start).
  assign p2_cw_idx = p2_cw_q - p2_cws_q;
  assign p2_cw_bit = (p2_status_q != ST_OK) ? (8'd1 << p2_cw_idx) : 8'd0;
  assign p2_flips_sum = {1'b0, p2_cur_word1_q[SM_FLIPS_LSB+:16]} + {1'b0, p2_flips_q};
  assign p2_cur_tier = p2_cur_word1_q[SM_TIER_LSB+:3];
  assign p2_is_read = (p2_cur_cwexp_q != 4'd0);
  assign p2_rd_nodata = p2_is_read && (p2_status_q != ST_OK);
  // Bits 0 .. cw_cnt - 1 (cw_cnt is 1 to 8).
  assign p2_all_mask = ~(8'hFF << p2_cur_cwexp_q);
  // Read summary: maxima of iterations, tier (a codeword not decoded does not count) and retry
  // steps; OR of the CRC flag and of the BCH flag; saturating sum of the flips.
  assign p2_summary = {
    p2_flips_sum[16] ? 16'hFFFF : p2_flips_sum[15:0],
    p2_cur_word1_q[SM_CRC] || p2_crc_q,
    1'b0,
    p2_cur_word1_q[SM_BCH] || p2_bch_q,
    (p2_retry_q > p2_cur_word1_q[SM_RETRY_LSB+:4]) ? p2_retry_q : p2_cur_word1_q[SM_RETRY_LSB+:4],
    (p2_tier_q != TIER_NONE && p2_tier_q > p2_cur_tier) ? p2_tier_q : p2_cur_tier,
    (p2_iter_q > p2_cur_word1_q[SM_ITER_LSB+:6]) ? p2_iter_q : p2_cur_word1_q[SM_ITER_LSB+:6]
  };

  always @* begin
    n_open     = p2_cur_open_q;
    n_opdone   = p2_cur_opdone_q;
    n_cwcnt    = p2_cur_cwcnt_q;
    n_cwexp    = p2_cur_cwexp_q;
    n_status   = p2_cur_status_q;
    n_word1    = p2_cur_word1_q;
    n_mask     = p2_cur_mask_q;
    n_complete = 1'b0;
    case (p2_type_q)
      EV_INIT: begin
        n_open     = !p2_imm_q;
        n_opdone   = 1'b0;
        n_cwcnt    = 4'd0;
        n_cwexp    = p2_cwexp_q;
        n_status   = p2_status_q;
        n_word1    = 32'd0;
        n_mask     = 8'd0;
        n_complete = p2_imm_q;
      end
      EV_FORCE: begin
        n_opdone   = 1'b1;
        n_cwcnt    = p2_cur_cwexp_q;
        n_status   = f_merge(p2_cur_status_q, ST_ABORTED);
        n_complete = 1'b1;
      end
      EV_OPDONE: begin
        n_opdone = 1'b1;
        n_status = f_merge(p2_cur_status_q, p2_status_q);
        n_word1  = p2_is_read ? p2_cur_word1_q : p2_data_q;
        if (p2_rd_nodata) begin
          // A read that failed at the die or left the scheduler without an operation: none of
          // its codewords reached the recovery controller, so none will report; all failed.
          // INVALID (only from the XOR rebuild engine: an invalid member-list entry) leaves the
          // mask empty, as for an invalid descriptor.
          n_cwcnt    = p2_cur_cwexp_q;
          n_mask     = p2_cur_mask_q | ((p2_status_q == ST_INVALID) ? 8'd0 : p2_all_mask);
          n_complete = 1'b1;
        end else begin
          n_complete = (p2_cur_cwcnt_q == p2_cur_cwexp_q);
        end
      end
      default: begin
        n_cwcnt    = p2_cwcnt_inc;
        n_status   = f_merge(p2_cur_status_q, p2_status_q);
        n_mask     = p2_cur_mask_q | p2_cw_bit;
        n_word1    = p2_summary;
        n_complete = p2_cur_opdone_q && (p2_cwcnt_inc == p2_cur_cwexp_q);
      end
    endcase
    if (n_complete) begin
      n_open = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_open_q <= {NUM_TAGS{1'b0}};
    end else if (p2_apply) begin
      pc_open_q[p2_tag_q] <= n_open;
    end
  end

  always @(posedge clk) begin
    if (p2_apply) begin
      pc_opdone_q[p2_tag_q]       <= n_opdone;
      pc_cwcnt_q[p2_tag_q*4+:4]   <= n_cwcnt;
      pc_cwexp_q[p2_tag_q*4+:4]   <= n_cwexp;
      pc_status_q[p2_tag_q*8+:8]  <= n_status;
      pc_word1_q[p2_tag_q*32+:32] <= n_word1;
      pc_mask_q[p2_tag_q*8+:8]    <= n_mask;
    end
  end

  assign pc_open       = pc_open_q;
  assign pc_done_valid = p2_apply && n_complete;
  assign pc_done_tag   = p2_tag_q;

  // ---------------------------------------------------------------------------------------------
  // Completion queue: one entry per completing tag, so it holds at most NUM_TAGS entries.
  // ---------------------------------------------------------------------------------------------
  // Room and occupancy are not needed (checker: never written while full).
  /* verilator lint_off UNUSEDSIGNAL */
  wire           cq_wr_ready;
  wire [TAG_W:0] cq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnf_fifo_sync #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_cq (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(pc_done_valid),
      .wr_ready(cq_wr_ready),
      .wr_data (p2_tag_q),
      .rd_valid(cq_valid),
      .rd_ready(cq_ready),
      .rd_data (cq_tag),
      .count   (cq_count)
  );

  always @(posedge clk) begin
    if (pr_en) begin
      pr_status  <= pc_status_q[pr_tag*8+:8];
      pr_word1   <= pc_word1_q[pr_tag*32+:32];
      pr_mask    <= pc_mask_q[pr_tag*8+:8];
      pr_is_read <= (pc_cwexp_q[pr_tag*4+:4] != 4'd0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error and counter events (registered)
  // ---------------------------------------------------------------------------------------------
  wire       p2_ev;
  wire [7:0] p2_ev_st;

  assign p2_ev    = p2_apply && (p2_type_q != EV_FORCE);
  assign p2_ev_st = p2_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_fetch_err   <= 1'b0;
      ev_invalid     <= 1'b0;
      ev_host_rd_err <= 1'b0;
      ev_host_wr_err <= 1'b0;
      ev_uncorr      <= 1'b0;
      ev_pe_fail     <= 1'b0;
      ev_timeout     <= 1'b0;
      ev_die_offline <= 1'b0;
      ev_wcrc_err    <= 1'b0;
      qm_cnt_valid   <= 1'b0;
    end else begin
      ev_fetch_err <= p2_ev && (p2_ev_st == ST_FETCH_ERR);
      ev_invalid <= p2_ev && (p2_ev_st == ST_INVALID);
      ev_host_rd_err <= p2_ev && (p2_ev_st == ST_HOST_RD_ERR);
      ev_host_wr_err <= p2_ev && (p2_ev_st == ST_HOST_WR_ERR);
      ev_uncorr <= p2_ev && (p2_ev_st == ST_UNCORR);
      ev_pe_fail <= p2_ev && (p2_ev_st == ST_PROG_FAIL || p2_ev_st == ST_ERASE_FAIL);
      ev_timeout <= p2_ev && (p2_ev_st == ST_TIMEOUT);
      ev_die_offline <= p2_ev && (p2_ev_st == ST_DIE_OFFLINE);
      ev_wcrc_err <= p2_ev && (p2_ev_st == ST_INT_DATA_ERR);
      qm_cnt_valid   <= p2_ev && (p2_type_q != EV_INIT) && !xr_rb_vec[p2_tag_q] &&
          (p2_ev_st == ST_PROG_FAIL || p2_ev_st == ST_ERASE_FAIL || p2_ev_st == ST_UNCORR ||
           p2_ev_st == ST_TIMEOUT);
    end
  end

  always @(posedge clk) begin
    if (p2_ev) begin
      qm_cnt_die <= p2_die_q;
      case (p2_ev_st)
        ST_PROG_FAIL: qm_cnt_kind <= CNT_PROG_FAIL;
        ST_ERASE_FAIL: qm_cnt_kind <= CNT_ERASE_FAIL;
        ST_UNCORR: qm_cnt_kind <= CNT_UNCORR;
        default: qm_cnt_kind <= CNT_TIMEOUT;
      endcase
    end
  end

endmodule
