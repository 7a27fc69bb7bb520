// bnf_rcv_rpt: codeword report and slot release of the recovery controller.
//
// Function: pops a context id from the report queue, reads the context's report fields the next
//   cycle into the report register and closes the context in the same cycle, then frees the
//   slots the context still owns (current, then the two extra soft slots; one per cycle on the
//   free handshake), then sends rc_cw and pulses rc_ev_tier[tier] (status OK or HOST_WR_ERR: the
//   codeword was decoded) or rc_ev_uncorr (status UNCORR).
// Ordering: the context closes before its slots are freed, so a freed slot can open a new
//   context at once.
// Handshakes: fr_* and rc_cw_* from the report register, held until ready.
// Latency: queue head to the first free 2 cycles; a report every 2 + (owned slots) cycles.
`include "bnf_assert.vh"
module bnf_rcv_rpt #(
    parameter integer CTX_W = 7,
    parameter integer TAG_W = 6
) (
    // clock and reset
    input  wire             clk,
    input  wire             rst_n,
    // report queue head
    input  wire             q_valid,
    input  wire [CTX_W-1:0] q_ctx,
    output wire             q_pop,
    // context read and close
    output wire [CTX_W-1:0] rd_idx,
    input  wire [TAG_W-1:0] rd_tag,
    input  wire [      2:0] rd_cw,
    input  wire [      7:0] rd_status,
    input  wire [      2:0] rd_tier,
    input  wire [      5:0] rd_iter,
    input  wire [     15:0] rd_flips,
    input  wire [      3:0] rd_step,
    input  wire             rd_crc,
    input  wire             rd_bch,
    input  wire [CTX_W-1:0] rd_cur,
    input  wire [CTX_W-1:0] rd_sa,
    input  wire [CTX_W-1:0] rd_sb,
    input  wire [      2:0] rd_own,
    output wire             cl_en,
    output wire [CTX_W-1:0] cl_idx,
    // slot free
    output wire             fr_valid,
    input  wire             fr_ready,
    output wire [CTX_W-1:0] fr_slot,
    // codeword report
    output wire             rc_cw_valid,
    input  wire             rc_cw_ready,
    output wire [TAG_W-1:0] rc_cw_tag,
    output wire [      2:0] rc_cw_cw,
    output wire [      7:0] rc_cw_status,
    output wire [      2:0] rc_cw_tier,
    output wire [      5:0] rc_cw_iter,
    output wire [     15:0] rc_cw_flips,
    output wire [      3:0] rc_cw_retry,
    output wire             rc_cw_crc_err,
    output wire             rc_cw_bch,
    // decode counters
    output wire [      3:0] rc_ev_tier,
    output wire             rc_ev_uncorr
);
  // The shared encodings are included whole; this module uses the status codes.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `BNF_ELAB_CHECK(g_chk_w, CTX_W >= 1 && TAG_W >= 1)

  reg              rp_s1_valid_q;
  reg  [CTX_W-1:0] rp_s1_ctx_q;
  reg              rp_valid_q;
  reg  [      2:0] rp_own_q;
  reg  [TAG_W-1:0] rp_tag_q;
  reg  [      2:0] rp_cw_q;
  reg  [      7:0] rp_status_q;
  reg  [      2:0] rp_tier_q;
  reg  [      5:0] rp_iter_q;
  reg  [     15:0] rp_flips_q;
  reg  [      3:0] rp_step_q;
  reg              rp_crc_q;
  reg              rp_bch_q;
  reg  [CTX_W-1:0] rp_cur_q;
  reg  [CTX_W-1:0] rp_sa_q;
  reg  [CTX_W-1:0] rp_sb_q;
  wire             rp_load;
  wire             rp_free_fire;
  wire             rp_cw_fire;
  reg  [      2:0] rp_own_nxt;
  reg  [CTX_W-1:0] rp_fr_slot;
  reg  [      3:0] rp_ev_tier_q;
  reg              rp_ev_uncorr_q;
  wire             rp_decoded;

  assign rp_cw_fire   = rc_cw_valid && rc_cw_ready;
  assign rp_free_fire = fr_valid && fr_ready;
  assign rp_load      = rp_s1_valid_q && (!rp_valid_q || rp_cw_fire);
  assign q_pop        = q_valid && (!rp_s1_valid_q || rp_load);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_s1_valid_q <= 1'b0;
      rp_valid_q    <= 1'b0;
    end else begin
      if (q_pop) begin
        rp_s1_valid_q <= 1'b1;
      end else if (rp_load) begin
        rp_s1_valid_q <= 1'b0;
      end
      if (rp_load) begin
        rp_valid_q <= 1'b1;
      end else if (rp_cw_fire) begin
        rp_valid_q <= 1'b0;
      end
    end
  end

  // Owned slots left to free: the lowest set bit goes first.
  always @* begin
    rp_own_nxt = rp_own_q;
    if (rp_free_fire) begin
      if (rp_own_q[0]) begin
        rp_own_nxt[0] = 1'b0;
      end else if (rp_own_q[1]) begin
        rp_own_nxt[1] = 1'b0;
      end else begin
        rp_own_nxt[2] = 1'b0;
      end
    end
  end

  always @* begin
    if (rp_own_q[0]) begin
      rp_fr_slot = rp_cur_q;
    end else if (rp_own_q[1]) begin
      rp_fr_slot = rp_sa_q;
    end else begin
      rp_fr_slot = rp_sb_q;
    end
  end

  always @(posedge clk) begin
    if (q_pop) begin
      rp_s1_ctx_q <= q_ctx;
    end
    if (rp_load) begin
      rp_own_q    <= rd_own;
      rp_tag_q    <= rd_tag;
      rp_cw_q     <= rd_cw;
      rp_status_q <= rd_status;
      rp_tier_q   <= rd_tier;
      rp_iter_q   <= rd_iter;
      rp_flips_q  <= rd_flips;
      rp_step_q   <= rd_step;
      rp_crc_q    <= rd_crc;
      rp_bch_q    <= rd_bch;
      rp_cur_q    <= rd_cur;
      rp_sa_q     <= rd_sa;
      rp_sb_q     <= rd_sb;
    end else begin
      rp_own_q <= rp_own_nxt;
    end
  end

  assign rd_idx        = rp_s1_ctx_q;
  assign cl_en         = rp_load;
  assign cl_idx        = rp_s1_ctx_q;

  assign fr_valid      = rp_valid_q && (rp_own_q != 3'b000);
  assign fr_slot       = rp_fr_slot;

  assign rc_cw_valid   = rp_valid_q && (rp_own_q == 3'b000);
  assign rc_cw_tag     = rp_tag_q;
  assign rc_cw_cw      = rp_cw_q;
  assign rc_cw_status  = rp_status_q;
  assign rc_cw_tier    = rp_tier_q;
  assign rc_cw_iter    = rp_iter_q;
  assign rc_cw_flips   = rp_flips_q;
  assign rc_cw_retry   = rp_step_q;
  assign rc_cw_crc_err = rp_crc_q;
  assign rc_cw_bch     = rp_bch_q;

  // Counter events, one cycle after the report.
  assign rp_decoded    = (rp_status_q == ST_OK) || (rp_status_q == ST_HOST_WR_ERR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_ev_tier_q   <= 4'd0;
      rp_ev_uncorr_q <= 1'b0;
    end else begin
      rp_ev_tier_q   <= (rp_cw_fire && rp_decoded) ? (4'd1 << rp_tier_q[1:0]) : 4'd0;
      rp_ev_uncorr_q <= rp_cw_fire && (rp_status_q == ST_UNCORR);
    end
  end

  assign rc_ev_tier   = rp_ev_tier_q;
  assign rc_ev_uncorr = rp_ev_uncorr_q;

endmodule
