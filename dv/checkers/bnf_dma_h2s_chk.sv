// bnf_dma_h2s_chk: bound checker of bnf_dma_h2s.
//
// Checks every handshake the unit drives (valid and payload held until ready: allocate, buffer
// write, free, AR, encoder job, staged report) and the staging job it takes, the AR burst rules
// (ID 5, at most 16 beats, aligned, no 4 KiB crossing), the write-pool allocation, that R data
// only comes for an issued burst, and the report rule: per accepted job either cw_cnt reports
// with err = 0 for distinct codewords, or one report with err = 1 (after at most cw_cnt - 1 good
// ones), and no report for a tag without a job. A job whose abort pulse came while it waited at
// the queue manager's output (or in its acceptance cycle) must end with err = 1. The tag-table
// lookup request is held, with its tag, until granted.
module bnf_dma_h2s_chk #(
    parameter int NUM_TAGS  = 64,
    parameter int AXI_DW    = 128,
    parameter int AXI_AW    = 48,
    parameter int Z_MAX     = 128,
    parameter int BC_MAX    = 144,
    parameter int BUF_SLOTS = 128
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   qm_h2s_valid,
    input logic                                   qm_h2s_ready,
    input logic [           $clog2(NUM_TAGS)-1:0] qm_h2s_tag,
    input logic [                            3:0] qm_h2s_cw_cnt,
    input logic                                   dh_alloc_valid,
    input logic                                   dh_alloc_ready,
    input logic                                   dh_alloc_pool,
    input logic [                            3:0] dh_alloc_n,
    input logic                                   dh_wr_valid,
    input logic                                   dh_wr_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] dh_wr_slot,
    input logic [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] dh_wr_word,
    input logic [                     AXI_DW-1:0] dh_wr_data,
    input logic                                   dh_free_valid,
    input logic                                   dh_free_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] dh_free_slot,
    input logic                                   dh_ar_valid,
    input logic                                   dh_ar_ready,
    input logic [                            3:0] dh_ar_id,
    input logic [                     AXI_AW-1:0] dh_ar_addr,
    input logic [                            7:0] dh_ar_len,
    input logic                                   dh_r_valid,
    input logic                                   dh_r_ready,
    input logic                                   dh_r_last,
    input logic                                   enc_job_valid,
    input logic                                   enc_job_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] enc_job_slot,
    input logic [           $clog2(NUM_TAGS)-1:0] enc_job_tag,
    input logic                                   dh_stg_valid,
    input logic                                   dh_stg_ready,
    input logic [           $clog2(NUM_TAGS)-1:0] dh_stg_tag,
    input logic [                            2:0] dh_stg_cw,
    input logic [          $clog2(BUF_SLOTS)-1:0] dh_stg_slot,
    input logic                                   dh_stg_err,
    input logic                                   qm_abort_valid,
    input logic [           $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    input logic                                   dh_tt_req,
    input logic                                   dh_tt_gnt,
    input logic [           $clog2(NUM_TAGS)-1:0] dh_tt_tag
);

  import bnf_chk_pkg::chk_fail;

  localparam int NBY = AXI_DW / 8;

  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  // Jobs by tag: codewords still due and a mask of those reported good.
  int due[int];
  bit [7:0] good[int];
  bit must_fail[int];
  bit wait_abort;
  int bursts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due.delete();
      good.delete();
      must_fail.delete();
      wait_abort = 1'b0;
      bursts <= 0;
    end else if (seen_reset) begin
      if (dh_ar_valid && dh_ar_ready)
        bursts <= bursts + 1 - ((dh_r_valid && dh_r_ready && dh_r_last) ? 1 : 0);
      else if (dh_r_valid && dh_r_ready && dh_r_last) bursts <= bursts - 1;
      if (dh_stg_valid && dh_stg_ready) begin
        int t;
        t = int'(dh_stg_tag);
        if (!due.exists(t)) begin
          chk_fail($sformatf("%m: dh_stg for tag %0d, which has no staging job", t));
        end else if (dh_stg_err) begin
          due.delete(t);
          good.delete(t);
          must_fail.delete(t);
        end else begin
          if (good[t][dh_stg_cw])
            chk_fail($sformatf("%m: tag %0d codeword %0d staged twice", t, dh_stg_cw));
          good[t][dh_stg_cw] = 1'b1;
          due[t] = due[t] - 1;
          if (due[t] == 0) begin
            if (must_fail[t])
              chk_fail($sformatf(
                       "%m: tag %0d aborted while its job waited, reported fully staged", t));
            due.delete(t);
            good.delete(t);
            must_fail.delete(t);
          end
        end
      end
      // An abort pulse for the job waiting at the queue manager's output.
      if (qm_h2s_valid && qm_abort_valid && qm_abort_tag == qm_h2s_tag) wait_abort = 1'b1;
      if (qm_h2s_valid && qm_h2s_ready) begin
        if (due.exists(int'(qm_h2s_tag)))
          chk_fail($sformatf("%m: staging job for tag %0d, which has one open", qm_h2s_tag));
        due[int'(qm_h2s_tag)]       = int'(qm_h2s_cw_cnt);
        good[int'(qm_h2s_tag)]      = '0;
        must_fail[int'(qm_h2s_tag)] = wait_abort;
        wait_abort                  = 1'b0;
      end
    end
  end

  // The queue manager's job is an input: held until accepted, like every handshake.
  a_h2s_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      qm_h2s_valid && !qm_h2s_ready |=> qm_h2s_valid && $stable(
      {qm_h2s_tag, qm_h2s_cw_cnt}
  ))
  else chk_fail($sformatf("%m: staging job dropped or changed before ready"));

  a_alloc_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      dh_alloc_valid && !dh_alloc_ready |=> dh_alloc_valid && $stable(
      {dh_alloc_pool, dh_alloc_n}
  ))
  else chk_fail($sformatf("%m: allocation request dropped or changed before ready"));

  a_alloc_pool :
  assert property (@(posedge clk) disable iff (chk_off) dh_alloc_valid |-> dh_alloc_pool)
  else chk_fail($sformatf("%m: staging allocation from the read pool"));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      dh_wr_valid && !dh_wr_ready |=> dh_wr_valid && $stable(
      {dh_wr_slot, dh_wr_word, dh_wr_data}
  ))
  else chk_fail($sformatf("%m: buffer write dropped or changed before ready"));

  a_free_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      dh_free_valid && !dh_free_ready |=> dh_free_valid && $stable(
      dh_free_slot
  ))
  else chk_fail($sformatf("%m: free dropped or changed before ready"));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      dh_ar_valid && !dh_ar_ready |=> dh_ar_valid && $stable(
      {dh_ar_id, dh_ar_addr, dh_ar_len}
  ))
  else chk_fail($sformatf("%m: AR dropped or changed before ready"));

  a_ar_burst :
  assert property (@(posedge clk) disable iff (chk_off)
      dh_ar_valid |-> dh_ar_id == 4'd5 && dh_ar_len <= 8'd15 && (int'(dh_ar_addr[11:0]) % NBY) == 0
      && int'(dh_ar_addr[11:0]) + (int'(dh_ar_len) + 1) * NBY <= 4096)
  else
    chk_fail($sformatf("%m: illegal AR: id %0d addr %h len %0d", dh_ar_id, dh_ar_addr, dh_ar_len));

  a_r_issued :
  assert property (@(posedge clk) disable iff (chk_off) dh_r_valid |-> bursts > 0
      || (dh_ar_valid && dh_ar_ready))
  else chk_fail($sformatf("%m: R data without an issued burst"));

  a_job_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      enc_job_valid && !enc_job_ready |=> enc_job_valid && $stable(
      {enc_job_slot, enc_job_tag}
  ))
  else chk_fail($sformatf("%m: encoder job dropped or changed before ready"));

  a_stg_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      dh_stg_valid && !dh_stg_ready |=> dh_stg_valid
      && $stable(
      {dh_stg_tag, dh_stg_cw, dh_stg_slot, dh_stg_err}
  ))
  else chk_fail($sformatf("%m: dh_stg dropped or changed before ready"));

  a_tt_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      dh_tt_req && !dh_tt_gnt |=> dh_tt_req && $stable(
      dh_tt_tag
  ))
  else chk_fail($sformatf("%m: tag-table lookup dropped or changed before its grant"));

endmodule

bind bnf_dma_h2s bnf_dma_h2s_chk #(
    .NUM_TAGS (NUM_TAGS),
    .AXI_DW   (AXI_DW),
    .AXI_AW   (AXI_AW),
    .Z_MAX    (Z_MAX),
    .BC_MAX   (BC_MAX),
    .BUF_SLOTS(BUF_SLOTS)
) u_bnf_dma_h2s_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .qm_h2s_valid  (qm_h2s_valid),
    .qm_h2s_ready  (qm_h2s_ready),
    .qm_h2s_tag    (qm_h2s_tag),
    .qm_h2s_cw_cnt (qm_h2s_cw_cnt),
    .dh_alloc_valid(dh_alloc_valid),
    .dh_alloc_ready(dh_alloc_ready),
    .dh_alloc_pool (dh_alloc_pool),
    .dh_alloc_n    (dh_alloc_n),
    .dh_wr_valid   (dh_wr_valid),
    .dh_wr_ready   (dh_wr_ready),
    .dh_wr_slot    (dh_wr_slot),
    .dh_wr_word    (dh_wr_word),
    .dh_wr_data    (dh_wr_data),
    .dh_free_valid (dh_free_valid),
    .dh_free_ready (dh_free_ready),
    .dh_free_slot  (dh_free_slot),
    .dh_ar_valid   (dh_ar_valid),
    .dh_ar_ready   (dh_ar_ready),
    .dh_ar_id      (dh_ar_id),
    .dh_ar_addr    (dh_ar_addr),
    .dh_ar_len     (dh_ar_len),
    .dh_r_valid    (dh_r_valid),
    .dh_r_ready    (dh_r_ready),
    .dh_r_last     (dh_r_last),
    .enc_job_valid (enc_job_valid),
    .enc_job_ready (enc_job_ready),
    .enc_job_slot  (enc_job_slot),
    .enc_job_tag   (enc_job_tag),
    .dh_stg_valid  (dh_stg_valid),
    .dh_stg_ready  (dh_stg_ready),
    .dh_stg_tag    (dh_stg_tag),
    .dh_stg_cw     (dh_stg_cw),
    .dh_stg_slot   (dh_stg_slot),
    .dh_stg_err    (dh_stg_err),
    .qm_abort_valid(qm_abort_valid),
    .qm_abort_tag  (qm_abort_tag),
    .dh_tt_req     (dh_tt_req),
    .dh_tt_gnt     (dh_tt_gnt),
    .dh_tt_tag     (dh_tt_tag)
);
