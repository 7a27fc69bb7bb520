// bnf_dec_mon: passive monitor bound to bnf_top that records the recovery controller's
// handshakes (codeword arrivals from the PHY adapters, decoder jobs and results, re-read
// requests, codeword reports) into bnf_dec_mon_pkg::ev_q, in handshake order, while
// bnf_dec_mon_pkg::enable is set. It checks nothing itself: the scoreboard compares the events
// with the reference model's prediction.
module bnf_dec_mon #(
    parameter int NUM_CH = 2,
    parameter int NUM_BF = 1,
    parameter int TAG_W  = 3,
    parameter int SLOT_W = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    // PHY adapters to the recovery controller
    input logic [       NUM_CH-1:0] ph_cw_valid,
    input logic [       NUM_CH-1:0] ph_cw_ready,
    input logic [ NUM_CH*TAG_W-1:0] ph_cw_tag,
    input logic [NUM_CH*SLOT_W-1:0] ph_cw_slot,
    input logic [     NUM_CH*3-1:0] ph_cw_cw,
    input logic [NUM_CH*SLOT_W-1:0] ph_cw_rctx,
    input logic [       NUM_CH-1:0] ph_cw_rctx_vld,
    // bit-flip decoder results
    input logic [       NUM_BF-1:0] bf_res_valid,
    input logic [       NUM_BF-1:0] bf_res_ready,
    input logic [NUM_BF*SLOT_W-1:0] bf_res_ctx,
    input logic [       NUM_BF-1:0] bf_res_ok,
    input logic [     NUM_BF*6-1:0] bf_res_iter,
    input logic [    NUM_BF*16-1:0] bf_res_flips,
    // min-sum decoder job and result
    input logic                     ms_job_valid,
    input logic                     ms_job_ready,
    input logic                     ms_job_soft,
    input logic [       SLOT_W-1:0] ms_job_ctx,
    input logic                     ms_res_valid,
    input logic                     ms_res_ready,
    input logic [       SLOT_W-1:0] ms_res_ctx,
    input logic                     ms_res_ok,
    input logic [              5:0] ms_res_iter,
    // re-read requests
    input logic                     rc_rd_valid,
    input logic                     rc_rd_ready,
    input logic [        TAG_W-1:0] rc_rd_tag,
    input logic [       SLOT_W-1:0] rc_rd_ctx,
    input logic [              2:0] rc_rd_cw,
    input logic [              3:0] rc_rd_oset,
    input logic                     rc_rd_soft,
    // codeword reports
    input logic                     rc_cw_valid,
    input logic                     rc_cw_ready,
    input logic [        TAG_W-1:0] rc_cw_tag,
    input logic [              2:0] rc_cw_cw,
    input logic [              7:0] rc_cw_status,
    input logic [              2:0] rc_cw_tier,
    input logic [              5:0] rc_cw_iter,
    input logic [             15:0] rc_cw_flips,
    input logic [              3:0] rc_cw_retry,
    input logic                     rc_cw_crc_err
);

  import bnf_dec_mon_pkg::*;

  longint unsigned cycle;
  initial cycle = 0;

  function automatic dev_t blank(dev_kind_e kind);
    dev_t e;
    e = '{kind: kind, cycle: cycle, default: 0};
    return e;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (enable && rst_n) begin
      dev_t e;
      for (int c = 0; c < NUM_CH; c++) begin
        if (ph_cw_valid[c] && ph_cw_ready[c]) begin
          e = blank(DEV_ARRIVE);
          e.unit = c;
          e.tag = int'(ph_cw_tag[c*TAG_W+:TAG_W]);
          e.slot = int'(ph_cw_slot[c*SLOT_W+:SLOT_W]);
          e.cw = int'(ph_cw_cw[c*3+:3]);
          e.ctx = int'(ph_cw_rctx[c*SLOT_W+:SLOT_W]);
          e.rctx_vld = ph_cw_rctx_vld[c];
          ev_q.push_back(e);
        end
      end
      for (int i = 0; i < NUM_BF; i++) begin
        if (bf_res_valid[i] && bf_res_ready[i]) begin
          e = blank(DEV_BF_RES);
          e.unit = i;
          e.ctx = int'(bf_res_ctx[i*SLOT_W+:SLOT_W]);
          e.ok = bf_res_ok[i];
          e.iter = int'(bf_res_iter[i*6+:6]);
          e.flips = int'(bf_res_flips[i*16+:16]);
          ev_q.push_back(e);
        end
      end
      if (ms_job_valid && ms_job_ready) begin
        e = blank(DEV_MS_JOB);
        e.ctx = int'(ms_job_ctx);
        e.is_soft = ms_job_soft;
        ev_q.push_back(e);
      end
      if (ms_res_valid && ms_res_ready) begin
        e = blank(DEV_MS_RES);
        e.ctx = int'(ms_res_ctx);
        e.ok = ms_res_ok;
        e.iter = int'(ms_res_iter);
        ev_q.push_back(e);
      end
      if (rc_rd_valid && rc_rd_ready) begin
        e = blank(DEV_RC_RD);
        e.tag = int'(rc_rd_tag);
        e.ctx = int'(rc_rd_ctx);
        e.cw = int'(rc_rd_cw);
        e.oset = int'(rc_rd_oset);
        e.is_soft = rc_rd_soft;
        ev_q.push_back(e);
      end
      if (rc_cw_valid && rc_cw_ready) begin
        e = blank(DEV_RC_CW);
        e.tag = int'(rc_cw_tag);
        e.cw = int'(rc_cw_cw);
        e.status = int'(rc_cw_status);
        e.tier = int'(rc_cw_tier);
        e.iter = int'(rc_cw_iter);
        e.flips = int'(rc_cw_flips);
        e.retry = int'(rc_cw_retry);
        e.crc = rc_cw_crc_err;
        ev_q.push_back(e);
      end
    end
  end

endmodule

// Bound into the RTL only: the gate-level netlist (BNF_GLS) has none of these internal names.
`ifndef BNF_GLS
bind bnf_top bnf_dec_mon #(
    .NUM_CH(NUM_CH),
    .NUM_BF(NUM_BF),
    .TAG_W (TAG_W),
    .SLOT_W(SLOT_W)
) u_bnf_dec_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .ph_cw_valid   (ph_cw_valid),
    .ph_cw_ready   (ph_cw_ready),
    .ph_cw_tag     (ph_cw_tag),
    .ph_cw_slot    (ph_cw_slot),
    .ph_cw_cw      (ph_cw_cw),
    .ph_cw_rctx    (ph_cw_rctx),
    .ph_cw_rctx_vld(ph_cw_rctx_vld),
    .bf_res_valid  (bf_res_valid),
    .bf_res_ready  (bf_res_ready),
    .bf_res_ctx    (bf_res_ctx),
    .bf_res_ok     (bf_res_ok),
    .bf_res_iter   (bf_res_iter),
    .bf_res_flips  (bf_res_flips),
    .ms_job_valid  (ms_job_valid),
    .ms_job_ready  (ms_job_ready),
    .ms_job_soft   (ms_job_soft),
    .ms_job_ctx    (ms_job_ctx),
    .ms_res_valid  (ms_res_valid),
    .ms_res_ready  (ms_res_ready),
    .ms_res_ctx    (ms_res_ctx),
    .ms_res_ok     (ms_res_ok),
    .ms_res_iter   (ms_res_iter),
    .rc_rd_valid   (rc_rd_valid),
    .rc_rd_ready   (rc_rd_ready),
    .rc_rd_tag     (rc_rd_tag),
    .rc_rd_ctx     (rc_rd_ctx),
    .rc_rd_cw      (rc_rd_cw),
    .rc_rd_oset    (rc_rd_oset),
    .rc_rd_soft    (rc_rd_soft),
    .rc_cw_valid   (rc_cw_valid),
    .rc_cw_ready   (rc_cw_ready),
    .rc_cw_tag     (rc_cw_tag),
    .rc_cw_cw      (rc_cw_cw),
    .rc_cw_status  (rc_cw_status),
    .rc_cw_tier    (rc_cw_tier),
    .rc_cw_iter    (rc_cw_iter),
    .rc_cw_flips   (rc_cw_flips),
    .rc_cw_retry   (rc_cw_retry),
    .rc_cw_crc_err (rc_cw_crc_err)
);
`endif
