// bnf_regs_irq_chk: bound checker of bnf_regs_irq.
//
// irq_cmpl equals IRQ_STATUS[0]; the pending bit sets only on a count or timer trigger, a clear
// without a trigger leaves it low, a count threshold of one sets it on the first entry, a count
// already at or above a nonzero threshold sets it in the next cycle (a threshold lowered below
// the entries counted); the error status keeps every set bit until a write of one clears it.
module bnf_regs_irq_chk #(
    parameter int ERR_BITS = 12
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ev_cmpl,
    input logic [         7:0] cfg_coal_count,
    input logic                irq_clr,
    input logic                irq_pending,
    input logic                irq_cmpl,
    input logic [         7:0] iq_cnt_q,
    input logic                iq_cnt_hit,
    input logic                iq_tm_hit,
    input logic [ERR_BITS-1:0] err_set,
    input logic [ERR_BITS-1:0] err_clr,
    input logic [ERR_BITS-1:0] err_status
);

  import bnf_chk_pkg::chk_fail;

  a_irq_is_pending :
  assert property (@(posedge clk) disable iff (!rst_n) irq_cmpl == irq_pending)
  else chk_fail($sformatf("%m: irq_cmpl differs from IRQ_STATUS[0]"));

  a_set_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_pending ##1 irq_pending |-> $past(
      iq_cnt_hit || iq_tm_hit
  ))
  else chk_fail($sformatf("%m: IRQ_STATUS[0] set without a trigger"));

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_clr && !iq_cnt_hit && !iq_tm_hit |=> !irq_pending)
  else chk_fail($sformatf("%m: IRQ_STATUS[0] not cleared"));

  a_count_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_coal_count == 8'd1 && ev_cmpl && !irq_pending |=> irq_pending)
  else chk_fail($sformatf("%m: a count threshold of 1 did not raise the interrupt"));

  a_count_reached :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_coal_count != 8'd0 && iq_cnt_q >= cfg_coal_count && !irq_pending && !irq_clr
      |=> irq_pending)
  else chk_fail($sformatf("%m: the entries counted reached coal_count, no interrupt"));

  a_err_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 err_status == (($past(
      err_status
  ) & ~$past(
      err_clr
  )) | $past(
      err_set
  )))
  else chk_fail($sformatf("%m: ERR_STATUS lost or gained a bit"));

endmodule

bind bnf_regs_irq bnf_regs_irq_chk #(
    .ERR_BITS(ERR_BITS)
) u_bnf_regs_irq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ev_cmpl       (ev_cmpl),
    .cfg_coal_count(cfg_coal_count),
    .irq_clr       (irq_clr),
    .irq_pending   (irq_pending),
    .irq_cmpl      (irq_cmpl),
    .iq_cnt_q      (iq_cnt_q),
    .iq_cnt_hit    (iq_cnt_hit),
    .iq_tm_hit     (iq_tm_hit),
    .err_set       (err_set),
    .err_clr       (err_clr),
    .err_status    (err_status)
);
