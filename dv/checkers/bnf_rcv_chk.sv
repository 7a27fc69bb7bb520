// bnf_rcv_chk: bound checker of bnf_rcv.
//
// Checks the handshakes the unit drives (bit-flip, combiner and min-sum jobs, re-reads,
// sector releases, frees: valid and payload held until ready), the one-hot decoder choice, that
// every decoder result and DMA report names a context with a job outstanding there (and every
// BCH engine result a live context waiting for the engine), that a
// re-read arrival names a live context waiting for it and a first read a slot whose context is
// not live, that a context opens only at a free index and is updated only while live, that no
// queue is pushed while full, and that there are never more reports than opened codewords.
module bnf_rcv_chk #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4,
    parameter int NUM_TAGS    = 64,
    parameter int NUM_BF      = 2,
    parameter int BUF_SLOTS   = 128
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [                  NUM_CH-1:0] ph_cw_valid,
    input logic [                  NUM_CH-1:0] ph_cw_ready,
    input logic [NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_cw_slot,
    input logic [NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_cw_rctx,
    input logic [                  NUM_CH-1:0] ph_cw_rctx_vld,
    input logic [                  NUM_BF-1:0] bf_job_valid,
    input logic [                  NUM_BF-1:0] bf_job_ready,
    input logic [NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_job_slot,
    input logic [NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_job_ctx,
    input logic [                  NUM_BF-1:0] bf_res_valid,
    input logic [                  NUM_BF-1:0] bf_res_ready,
    input logic [NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_res_ctx,
    input logic                                sc_job_valid,
    input logic                                sc_job_ready,
    input logic                                sc_job_soft,
    input logic [       $clog2(BUF_SLOTS)-1:0] sc_job_slot0,
    input logic                                ms_job_valid,
    input logic                                ms_job_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] ms_job_wb_slot,
    input logic [       $clog2(BUF_SLOTS)-1:0] ms_job_ctx,
    input logic                                ms_res_valid,
    input logic                                ms_res_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] ms_res_ctx,
    input logic                                bc_res_valid,
    input logic                                bc_res_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] bc_res_ctx,
    input logic                                rc_rd_valid,
    input logic                                rc_rd_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] rc_rd_ctx,
    input logic [                         3:0] rc_rd_oset,
    input logic                                rc_rd_soft,
    input logic                                rc_s2h_valid,
    input logic                                rc_s2h_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] rc_s2h_ctx,
    input logic [       $clog2(BUF_SLOTS)-1:0] rc_s2h_slot,
    input logic                                ds_done_valid,
    input logic                                ds_done_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] ds_done_ctx,
    input logic                                rc_cw_valid,
    input logic                                rc_cw_ready,
    input logic                                rc_free_valid,
    input logic                                rc_free_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] rc_free_slot,
    input logic [               BUF_SLOTS-1:0] cx_live_q,
    input logic [                         1:0] cx_phase_q    [BUF_SLOTS],
    input logic                                ev_wr_en,
    input logic                                ev_wr_open,
    input logic [       $clog2(BUF_SLOTS)-1:0] ev_wr_idx,
    input logic [                         4:0] ev_q_push,
    input logic [                         4:0] qu_wr_ready,
    input logic                                ev_fa_push,
    input logic                                fa_wr_ready,
    input logic                                ev_fb_push,
    input logic                                fb_wr_ready
);

  import bnf_chk_pkg::chk_fail;

  localparam int SW = $clog2(BUF_SLOTS);
  localparam logic [1:0] PH_WAIT = 2'd1;
  localparam logic [1:0] PH_BCH = 2'd3;

  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  // Jobs outstanding per decoder, at the min-sum decoder and at the DMA, by context.
  int bf_out[NUM_BF][int];
  int ms_out[int];
  int dma_out[int];
  int opened;
  int reported;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < NUM_BF; d++) bf_out[d].delete();
      ms_out.delete();
      dma_out.delete();
      opened   <= 0;
      reported <= 0;
    end else if (seen_reset) begin
      for (int d = 0; d < NUM_BF; d++) begin
        if (bf_res_valid[d] && bf_res_ready[d]) begin
          int c;
          c = int'(bf_res_ctx[d*SW+:SW]);
          if (!bf_out[d].exists(c))
            chk_fail($sformatf("%m: bf_res %0d for context %0d without a job", d, c));
          else bf_out[d].delete(c);
        end
        if (bf_job_valid[d] && bf_job_ready[d]) bf_out[d][int'(bf_job_ctx[d*SW+:SW])] = 1;
      end
      if (ms_res_valid && ms_res_ready) begin
        if (!ms_out.exists(int'(ms_res_ctx)))
          chk_fail($sformatf("%m: ms_res for context %0d without a job", ms_res_ctx));
        else ms_out.delete(int'(ms_res_ctx));
      end
      if (ms_job_valid && ms_job_ready) ms_out[int'(ms_job_ctx)] = 1;
      // an engine result names a live context waiting for the engine
      if (bc_res_valid && bc_res_ready) begin
        if (!cx_live_q[bc_res_ctx] || cx_phase_q[bc_res_ctx] != PH_BCH)
          chk_fail($sformatf("%m: bc_res for context %0d, which waits for no engine", bc_res_ctx));
      end
      if (ds_done_valid && ds_done_ready) begin
        if (!dma_out.exists(int'(ds_done_ctx)))
          chk_fail($sformatf("%m: ds_done for context %0d without a release", ds_done_ctx));
        else dma_out.delete(int'(ds_done_ctx));
      end
      if (rc_s2h_valid && rc_s2h_ready) dma_out[int'(rc_s2h_ctx)] = 1;
      // arrivals
      for (int c = 0; c < NUM_CH; c++) begin
        if (ph_cw_valid[c] && ph_cw_ready[c]) begin
          if (ph_cw_rctx_vld[c]) begin
            int x;
            x = int'(ph_cw_rctx[c*SW+:SW]);
            if (!cx_live_q[x] || cx_phase_q[x] != PH_WAIT)
              chk_fail($sformatf("%m: re-read arrival for context %0d, which waits for none", x));
          end else begin
            if (cx_live_q[ph_cw_slot[c*SW+:SW]])
              chk_fail($sformatf(
                       "%m: first read in slot %0d while its context is live", ph_cw_slot[c*SW+:SW]
                       ));
          end
        end
      end
      opened   <= opened + $countones(ph_cw_valid & ph_cw_ready & ~ph_cw_rctx_vld);
      reported <= reported + ((rc_cw_valid && rc_cw_ready) ? 1 : 0);
      if (reported > opened) chk_fail($sformatf("%m: more reports than codewords"));
    end
  end

  for (genvar d = 0; d < NUM_BF; d++) begin : g_bf
    a_bf_job_hold :
    assert property (@(posedge clk) disable iff (chk_off)
        bf_job_valid[d] && !bf_job_ready[d] |=> bf_job_valid[d]
        && $stable(
        {bf_job_slot[d*SW+:SW], bf_job_ctx[d*SW+:SW]}
    ))
    else chk_fail($sformatf("%m: bit-flip job %0d dropped or changed before ready", d));
  end

  a_bf_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(bf_job_valid))
  else chk_fail($sformatf("%m: bit-flip job offered to several decoders"));

  a_sc_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      sc_job_valid && !sc_job_ready |=> sc_job_valid && $stable(
      {sc_job_soft, sc_job_slot0}
  ))
  else chk_fail($sformatf("%m: combiner job dropped or changed before ready"));

  a_ms_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_job_valid && !ms_job_ready |=> ms_job_valid && $stable(
      {ms_job_wb_slot, ms_job_ctx}
  ))
  else chk_fail($sformatf("%m: min-sum job dropped or changed before ready"));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rc_rd_valid && !rc_rd_ready |=> rc_rd_valid && $stable(
      {rc_rd_ctx, rc_rd_oset, rc_rd_soft}
  ))
  else chk_fail($sformatf("%m: re-read dropped or changed before ready"));

  a_s2h_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rc_s2h_valid && !rc_s2h_ready |=> rc_s2h_valid && $stable(
      {rc_s2h_ctx, rc_s2h_slot}
  ))
  else chk_fail($sformatf("%m: sector release dropped or changed before ready"));

  a_free_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rc_free_valid && !rc_free_ready |=> rc_free_valid && $stable(
      rc_free_slot
  ))
  else chk_fail($sformatf("%m: free dropped or changed before ready"));

  a_open_free :
  assert property (@(posedge clk) disable iff (chk_off)
      ev_wr_en && ev_wr_open |-> !cx_live_q[ev_wr_idx])
  else chk_fail($sformatf("%m: context %0d opened while live", ev_wr_idx));

  a_update_live :
  assert property (@(posedge clk) disable iff (chk_off)
      ev_wr_en && !ev_wr_open |-> cx_live_q[ev_wr_idx])
  else chk_fail($sformatf("%m: event for context %0d, which is not live", ev_wr_idx));

  a_queue_room :
  assert property (@(posedge clk) disable iff (chk_off)
      ((ev_q_push & ~qu_wr_ready) == '0) && (!ev_fa_push || fa_wr_ready)
      && (!ev_fb_push || fb_wr_ready))
  else chk_fail($sformatf("%m: queue pushed while full"));

endmodule

bind bnf_rcv bnf_rcv_chk #(
    .NUM_CH     (NUM_CH),
    .DIES_PER_CH(DIES_PER_CH),
    .NUM_TAGS   (NUM_TAGS),
    .NUM_BF     (NUM_BF),
    .BUF_SLOTS  (BUF_SLOTS)
) u_bnf_rcv_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ph_cw_valid   (ph_cw_valid),
    .ph_cw_ready   (ph_cw_ready),
    .ph_cw_slot    (ph_cw_slot),
    .ph_cw_rctx    (ph_cw_rctx),
    .ph_cw_rctx_vld(ph_cw_rctx_vld),
    .bf_job_valid  (bf_job_valid),
    .bf_job_ready  (bf_job_ready),
    .bf_job_slot   (bf_job_slot),
    .bf_job_ctx    (bf_job_ctx),
    .bf_res_valid  (bf_res_valid),
    .bf_res_ready  (bf_res_ready),
    .bf_res_ctx    (bf_res_ctx),
    .sc_job_valid  (sc_job_valid),
    .sc_job_ready  (sc_job_ready),
    .sc_job_soft   (sc_job_soft),
    .sc_job_slot0  (sc_job_slot0),
    .ms_job_valid  (ms_job_valid),
    .ms_job_ready  (ms_job_ready),
    .ms_job_wb_slot(ms_job_wb_slot),
    .ms_job_ctx    (ms_job_ctx),
    .ms_res_valid  (ms_res_valid),
    .ms_res_ready  (ms_res_ready),
    .ms_res_ctx    (ms_res_ctx),
    .bc_res_valid  (bc_res_valid),
    .bc_res_ready  (bc_res_ready),
    .bc_res_ctx    (bc_res_ctx),
    .rc_rd_valid   (rc_rd_valid),
    .rc_rd_ready   (rc_rd_ready),
    .rc_rd_ctx     (rc_rd_ctx),
    .rc_rd_oset    (rc_rd_oset),
    .rc_rd_soft    (rc_rd_soft),
    .rc_s2h_valid  (rc_s2h_valid),
    .rc_s2h_ready  (rc_s2h_ready),
    .rc_s2h_ctx    (rc_s2h_ctx),
    .rc_s2h_slot   (rc_s2h_slot),
    .ds_done_valid (ds_done_valid),
    .ds_done_ready (ds_done_ready),
    .ds_done_ctx   (ds_done_ctx),
    .rc_cw_valid   (rc_cw_valid),
    .rc_cw_ready   (rc_cw_ready),
    .rc_free_valid (rc_free_valid),
    .rc_free_ready (rc_free_ready),
    .rc_free_slot  (rc_free_slot),
    .cx_live_q     (cx_live_q),
    .cx_phase_q    (cx_phase_q),
    .ev_wr_en      (ev_wr_en),
    .ev_wr_open    (ev_wr_open),
    .ev_wr_idx     (ev_wr_idx),
    .ev_q_push     (ev_q_push),
    .qu_wr_ready   (qu_wr_ready),
    .ev_fa_push    (ev_fa_push),
    .fa_wr_ready   (fa_wr_ready),
    .ev_fb_push    (ev_fb_push),
    .fb_wr_ready   (fb_wr_ready)
);
