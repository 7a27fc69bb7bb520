// bnf_regs_glob_chk: bound checker of bnf_regs_glob.
//
// The completion doorbell, abort and perf_clear pulses come only in the cycle after a write of
// their register; the doorbells are one-hot or zero; a read hit never comes with an unknown
// word; the configuration outputs are known after reset.
module bnf_regs_glob_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        wr,
    input logic [15:0] wr_addr,
    input logic        rd_hit,
    input logic [31:0] rd_data,
    input logic [ 3:0] rg_sq_db,
    input logic        rg_cq_db,
    input logic        rg_abort_valid,
    input logic        rg_perf_clear,
    input logic        cfg_enable,
    input logic        cfg_susp_en,
    input logic [ 7:0] cfg_opc_suspend
);

  import bnf_chk_pkg::chk_fail;

  a_cq_db :
  assert property (@(posedge clk) disable iff (!rst_n) rg_cq_db |-> $past(
      wr && wr_addr == 16'h018C
  ))
  else chk_fail($sformatf("%m: completion doorbell without a CQ_HEAD write"));

  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n) rg_abort_valid |-> $past(
      wr && wr_addr == 16'h01A0
  ))
  else chk_fail($sformatf("%m: abort pulse without an ABORT write"));

  a_perf_clear :
  assert property (@(posedge clk) disable iff (!rst_n) rg_perf_clear |-> $past(
      wr && wr_addr == 16'h0900
  ))
  else chk_fail($sformatf("%m: perf_clear without a PERF_CTRL write"));

  a_db_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rg_sq_db))
  else chk_fail($sformatf("%m: more than one doorbell pulse"));

  a_rd_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_hit |-> !$isunknown(rd_data))
  else chk_fail($sformatf("%m: unknown read word"));

  a_cfg_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cfg_enable, cfg_susp_en, cfg_opc_suspend, rg_cq_db, rg_abort_valid, rg_perf_clear}
  ))
  else chk_fail($sformatf("%m: unknown configuration output or pulse"));

endmodule

bind bnf_regs_glob bnf_regs_glob_chk u_bnf_regs_glob_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr             (wr),
    .wr_addr        (wr_addr),
    .rd_hit         (rd_hit),
    .rd_data        (rd_data),
    .rg_sq_db       (rg_sq_db),
    .rg_cq_db       (rg_cq_db),
    .rg_abort_valid (rg_abort_valid),
    .rg_perf_clear  (rg_perf_clear),
    .cfg_enable     (cfg_enable),
    .cfg_susp_en    (cfg_susp_en),
    .cfg_opc_suspend(cfg_opc_suspend)
);
