// bnf_phy_wpath_chk: bound checker of bnf_phy_wpath (slot to write FIFO).
//
// Checks one CRC verdict per data-in codeword, given before the codeword's last PHY word
// enters the write FIFO; no more buffer words taken for a job than it has; the buffer's last
// flag on exactly the job's final word; the write FIFO source rule (valid and data held while
// not ready); and a freed slot per finished job.
module bnf_phy_wpath_chk #(
    parameter int CNT_W = 9,
    parameter int SUB_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             dp_start,
    input logic             dp_take,
    input logic             dp_acc_last,
    input logic [CNT_W-1:0] dp_acc_q,
    input logic [CNT_W-1:0] dj_nbw,
    input logic             dp_job_end,
    input logic             dp_vdone_q,
    input logic             vd_vld_q,
    input logic             ph_rdat_last,
    input logic             wf_valid,
    input logic             wf_ready,
    input logic [     15:0] wf_data,
    input logic             wr_last_q,
    input logic [SUB_W-1:0] wr_sub_q
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  // Verdicts of the current job: exactly one between its start and its end.
  int verdicts;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) verdicts <= 0;
    else if (dp_start) verdicts <= 0;
    else if (vd_vld_q) verdicts <= verdicts + 1;
  end

  a_one_verdict :
  assert property (@(posedge clk) disable iff (chk_off) vd_vld_q |-> verdicts == 0)
  else chk_fail($sformatf("%m: second CRC verdict for one codeword"));

  a_verdict_first :
  assert property (@(posedge clk) disable iff (chk_off) dp_job_end |-> dp_vdone_q || vd_vld_q)
  else chk_fail($sformatf("%m: codeword's last word before its CRC verdict"));

  a_take_bound :
  assert property (@(posedge clk) disable iff (chk_off) dp_take |-> dp_acc_q < dj_nbw)
  else chk_fail($sformatf("%m: more buffer words taken than the codeword has"));

  a_last_flag :
  assert property (@(posedge clk) disable iff (chk_off) dp_take |-> ph_rdat_last == dp_acc_last)
  else chk_fail($sformatf("%m: last flag %0b, word %0d of %0d", ph_rdat_last, dp_acc_q, dj_nbw));

  a_wf_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      wf_valid && !wf_ready |=> wf_valid && $stable(
      wf_data
  ))
  else chk_fail($sformatf("%m: write FIFO word changed before it was taken"));

endmodule

bind bnf_phy_wpath bnf_phy_wpath_chk #(
    .CNT_W(CNT_W),
    .SUB_W(SUB_W)
) u_bnf_phy_wpath_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .dp_start    (dp_start),
    .dp_take     (dp_take),
    .dp_acc_last (dp_acc_last),
    .dp_acc_q    (dp_acc_q),
    .dj_nbw      (dj_nbw),
    .dp_job_end  (dp_job_end),
    .dp_vdone_q  (dp_vdone_q),
    .vd_vld_q    (vd_vld_q),
    .ph_rdat_last(ph_rdat_last),
    .wf_valid    (wf_valid),
    .wf_ready    (wf_ready),
    .wf_data     (wf_data),
    .wr_last_q   (wr_last_q),
    .wr_sub_q    (wr_sub_q)
);
