// bnf_regs_chk: bound checker of bnf_regs.
//
// APB: pready always 1, pslverr only in an access phase, a known prdata in every read access.
// Pulses: doorbells one-hot or zero, a code-table broadcast only after an accepted CTAB_DATA
// write, abort only after an ABORT write. irq_err follows ERR_STATUS & ~ERR_MASK one cycle
// later. The blocks' own checks are in the checkers bound to them.
module bnf_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq_err,
    input logic        irq_cmpl,
    input logic [ 3:0] rg_sq_db,
    input logic        rg_abort_valid,
    input logic        ctab_wr_valid,
    input logic [11:0] iq_err_status,
    input logic [11:0] cfg_err_mask
);

  import bnf_chk_pkg::chk_fail;

  logic acc_wr_ok;

  assign acc_wr_ok = psel && penable && pwrite && !pslverr;

  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pready)
  else chk_fail($sformatf("%m: pready low"));

  a_slverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else chk_fail($sformatf("%m: pslverr outside an access phase"));

  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ))
  else chk_fail($sformatf("%m: unknown prdata or pslverr in a read access"));

  a_db_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rg_sq_db))
  else chk_fail($sformatf("%m: more than one doorbell pulse"));

  a_ctab_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) ctab_wr_valid |-> $past(
      acc_wr_ok && {paddr[15:2], 2'b00} == 16'h0644
  ))
  else chk_fail($sformatf("%m: code-table broadcast without an accepted CTAB_DATA write"));

  a_abort_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) rg_abort_valid |-> $past(
      acc_wr_ok && {paddr[15:2], 2'b00} == 16'h01A0
  ))
  else chk_fail($sformatf("%m: abort pulse without an ABORT write"));

  a_irq_err :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq_err == $past(
      |(iq_err_status & ~cfg_err_mask)
  ))
  else chk_fail($sformatf("%m: irq_err does not follow ERR_STATUS and ERR_MASK"));

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {irq_err, irq_cmpl, rg_sq_db, rg_abort_valid, ctab_wr_valid, pslverr}
  ))
  else chk_fail($sformatf("%m: unknown interrupt or pulse output"));

endmodule

bind bnf_regs bnf_regs_chk u_bnf_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .paddr         (paddr),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq_err       (irq_err),
    .irq_cmpl      (irq_cmpl),
    .rg_sq_db      (rg_sq_db),
    .rg_abort_valid(rg_abort_valid),
    .ctab_wr_valid (ctab_wr_valid),
    .iq_err_status (iq_err_status),
    .cfg_err_mask  (cfg_err_mask)
);
