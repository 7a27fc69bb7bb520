// bnf_rcv_jobs_chk: bound checker of bnf_rcv_jobs (the recovery controller's dispatchers).
//
// Checks that a bit-flip job goes to one decoder at a time, that no decoder holds more than its
// BF_CREDITS jobs (jobs taken minus results returned), that every job port holds valid and
// payload until ready, and that a dispatcher pops a queue only while it has an entry.
module bnf_rcv_jobs_chk #(
    parameter int NUM_BF    = 2,
    parameter int BUF_SLOTS = 128
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [                         3:0] q_valid,
    input logic [                         3:0] q_pop,
    input logic [                  NUM_BF-1:0] bf_job_valid,
    input logic [                  NUM_BF-1:0] bf_job_ready,
    input logic [NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_job_slot,
    input logic [NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_job_ctx,
    input logic [                  NUM_BF-1:0] bf_res_valid,
    input logic [                  NUM_BF-1:0] bf_res_ready,
    input logic                                sc_job_valid,
    input logic                                sc_job_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] sc_job_slot0,
    input logic                                ms_job_valid,
    input logic                                ms_job_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] ms_job_ctx,
    input logic                                rc_rd_valid,
    input logic                                rc_rd_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] rc_rd_ctx,
    input logic                                rc_s2h_valid,
    input logic                                rc_s2h_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] rc_s2h_ctx
);

  import bnf_chk_pkg::chk_fail;

  localparam int BF_CREDITS = 2;

  logic chk_off;
  assign chk_off = !rst_n;

  int held[NUM_BF];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (held[d]) held[d] <= 0;
    end else begin
      for (int d = 0; d < NUM_BF; d++) begin
        int n;
        n = held[d] + int'(bf_job_valid[d] && bf_job_ready[d])
            - int'(bf_res_valid[d] && bf_res_ready[d]);
        if (n > BF_CREDITS || n < 0)
          chk_fail($sformatf("%m: decoder %0d holds %0d jobs (credits %0d)", d, n, BF_CREDITS));
        held[d] <= n;
      end
    end
  end

  a_bf_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(bf_job_valid))
  else chk_fail($sformatf("%m: bit-flip job offered to several decoders: %b", bf_job_valid));

  a_bf_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      (bf_job_valid & ~bf_job_ready) != '0 |=> $stable(
      bf_job_valid
  ) && $stable(
      {bf_job_slot, bf_job_ctx}
  ))
  else chk_fail($sformatf("%m: bit-flip job dropped or changed before ready"));

  a_sc_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      sc_job_valid && !sc_job_ready |=> sc_job_valid && $stable(
      sc_job_slot0
  ))
  else chk_fail($sformatf("%m: combiner job dropped or changed before ready"));

  a_ms_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_job_valid && !ms_job_ready |=> ms_job_valid && $stable(
      ms_job_ctx
  ))
  else chk_fail($sformatf("%m: min-sum job dropped or changed before ready"));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rc_rd_valid && !rc_rd_ready |=> rc_rd_valid && $stable(
      rc_rd_ctx
  ))
  else chk_fail($sformatf("%m: re-read dropped or changed before ready"));

  a_s2h_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rc_s2h_valid && !rc_s2h_ready |=> rc_s2h_valid && $stable(
      rc_s2h_ctx
  ))
  else chk_fail($sformatf("%m: sector release dropped or changed before ready"));

  a_pop :
  assert property (@(posedge clk) disable iff (chk_off) (q_pop & ~q_valid) == '0)
  else chk_fail($sformatf("%m: queue popped while empty: pop %b valid %b", q_pop, q_valid));

endmodule

bind bnf_rcv_jobs bnf_rcv_jobs_chk #(
    .NUM_BF   (NUM_BF),
    .BUF_SLOTS(BUF_SLOTS)
) u_bnf_rcv_jobs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .q_valid     (q_valid),
    .q_pop       (q_pop),
    .bf_job_valid(bf_job_valid),
    .bf_job_ready(bf_job_ready),
    .bf_job_slot (bf_job_slot),
    .bf_job_ctx  (bf_job_ctx),
    .bf_res_valid(bf_res_valid),
    .bf_res_ready(bf_res_ready),
    .sc_job_valid(sc_job_valid),
    .sc_job_ready(sc_job_ready),
    .sc_job_slot0(sc_job_slot0),
    .ms_job_valid(ms_job_valid),
    .ms_job_ready(ms_job_ready),
    .ms_job_ctx  (ms_job_ctx),
    .rc_rd_valid (rc_rd_valid),
    .rc_rd_ready (rc_rd_ready),
    .rc_rd_ctx   (rc_rd_ctx),
    .rc_s2h_valid(rc_s2h_valid),
    .rc_s2h_ready(rc_s2h_ready),
    .rc_s2h_ctx  (rc_s2h_ctx)
);
