// bnf_regs_log_chk: bound checker of bnf_regs_log.
//
// The log is popped only when it holds a record; a record is dropped (lg_overflow) only while
// the log is full, and never pushed then; the count stays within the depth.
module bnf_regs_log_chk #(
    parameter int LOG_DEPTH = 16,
    parameter int CNT_W     = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic             lg_pop,
    input logic             lg_push,
    input logic             lg_rd_valid,
    input logic             lg_wr_ready,
    input logic             lg_overflow,
    input logic [CNT_W-1:0] lg_count
);

  import bnf_chk_pkg::chk_fail;

  a_log_pop :
  assert property (@(posedge clk) disable iff (!rst_n) lg_pop |-> lg_rd_valid)
  else chk_fail($sformatf("%m: error log popped while empty"));

  a_overflow_full :
  assert property (@(posedge clk) disable iff (!rst_n) lg_overflow |-> !lg_wr_ready && !lg_push)
  else chk_fail($sformatf("%m: record dropped while the log had room"));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) lg_count <= CNT_W'(LOG_DEPTH))
  else chk_fail($sformatf("%m: log count %0d above the depth", lg_count));

endmodule

bind bnf_regs_log bnf_regs_log_chk #(
    .LOG_DEPTH(LOG_DEPTH),
    .CNT_W    (CNT_W)
) u_bnf_regs_log_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .lg_pop     (lg_pop),
    .lg_push    (lg_push),
    .lg_rd_valid(lg_rd_valid),
    .lg_wr_ready(lg_wr_ready),
    .lg_overflow(lg_overflow),
    .lg_count   (lg_count)
);
