// bnf_rcv_disp_chk: bound checker of bnf_rcv_disp.
//
// Checks that the queue is read only when it has an entry, that the job and the drop are held
// with their payload until ready and never offered together, and that the unit choice of a job
// is one-hot.
module bnf_rcv_disp_chk #(
    parameter int CTX_W = 7,
    parameter int PW    = 8,
    parameter int SELW  = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             q_valid,
    input logic             q_pop,
    input logic             job_valid,
    input logic             job_ready,
    input logic [CTX_W-1:0] job_ctx,
    input logic [   PW-1:0] job_data,
    input logic [ SELW-1:0] job_sel,
    input logic             dd_valid,
    input logic             dd_ready,
    input logic [CTX_W-1:0] dd_ctx
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_pop :
  assert property (@(posedge clk) disable iff (chk_off) q_pop |-> q_valid)
  else chk_fail($sformatf("%m: queue read while empty"));

  a_job_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      job_valid && !job_ready |=> job_valid && $stable(
      {job_ctx, job_data, job_sel}
  ))
  else chk_fail($sformatf("%m: job dropped or changed before ready"));

  a_dd_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      dd_valid && !dd_ready |=> dd_valid && $stable(
      dd_ctx
  ))
  else chk_fail($sformatf("%m: drop dropped or changed before ready"));

  a_exclusive :
  assert property (@(posedge clk) disable iff (chk_off) !(job_valid && dd_valid))
  else chk_fail($sformatf("%m: job and drop offered together"));

  a_sel_onehot :
  assert property (@(posedge clk) disable iff (chk_off) job_valid |-> $onehot(job_sel))
  else chk_fail($sformatf("%m: job unit choice %b is not one-hot", job_sel));

endmodule

bind bnf_rcv_disp bnf_rcv_disp_chk #(
    .CTX_W(CTX_W),
    .PW   (PW),
    .SELW (SELW)
) u_bnf_rcv_disp_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .q_valid  (q_valid),
    .q_pop    (q_pop),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_ctx  (job_ctx),
    .job_data (job_data),
    .job_sel  (job_sel),
    .dd_valid (dd_valid),
    .dd_ready (dd_ready),
    .dd_ctx   (dd_ctx)
);
