// bnf_regs_die_chk: bound checker of bnf_regs_die.
//
// The die error counts and the suspend counts never fall except at a clear and move by at most
// one per cycle; a suspend count moves only in the cycle after a registered suspend event of
// its die and kind; the event registers are never unknown.
module bnf_regs_die_chk #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4,
    parameter int DIE_W       = 5
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             perf_clear,
    input logic [NUM_CH*DIES_PER_CH*32-1:0] dc_die_err_q,
    input logic [NUM_CH*DIES_PER_CH*32-1:0] dc_die_susp_q,
    input logic                             dc_err_vld_q,
    input logic                             dc_susp_vld_q,
    input logic [                DIE_W-1:0] dc_susp_die_q,
    input logic                             dc_susp_cross_q
);

  import bnf_chk_pkg::chk_fail;

  localparam int NUM_DIES = NUM_CH * DIES_PER_CH;

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({dc_err_vld_q, dc_susp_vld_q}))
  else chk_fail($sformatf("%m: unknown event register"));

  for (genvar d = 0; d < NUM_DIES; d++) begin : g_die
    for (genvar k = 0; k < 4; k++) begin : g_kind
      a_die_err :
      assert property (@(posedge clk) disable iff (!rst_n) ##1 !$past(
          perf_clear
      ) |-> dc_die_err_q[d*32+k*8+:8] == $past(
          dc_die_err_q[d*32+k*8+:8]
      ) || dc_die_err_q[d*32+k*8+:8] == $past(
          dc_die_err_q[d*32+k*8+:8]
      ) + 8'd1)
      else chk_fail($sformatf("%m: die %0d error count %0d moved by more than one", d, k));
    end
    for (genvar k = 0; k < 2; k++) begin : g_susp
      a_susp_step :
      assert property (@(posedge clk) disable iff (!rst_n) ##1 !$past(
          perf_clear
      ) && dc_die_susp_q[d*32+k*16+:16] != $past(
          dc_die_susp_q[d*32+k*16+:16]
      ) |-> dc_die_susp_q[d*32+k*16+:16] == $past(
          dc_die_susp_q[d*32+k*16+:16]
      ) + 16'd1 && $past(
          dc_susp_vld_q && dc_susp_die_q == d[DIE_W-1:0] && dc_susp_cross_q == k[0]
      ))
      else chk_fail($sformatf("%m: die %0d suspend count %0d moved without its event", d, k));
    end
  end

endmodule

bind bnf_regs_die bnf_regs_die_chk #(
    .NUM_CH     (NUM_CH),
    .DIES_PER_CH(DIES_PER_CH),
    .DIE_W      (DIE_W)
) u_bnf_regs_die_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .perf_clear     (perf_clear),
    .dc_die_err_q   (dc_die_err_q),
    .dc_die_susp_q  (dc_die_susp_q),
    .dc_err_vld_q   (dc_err_vld_q),
    .dc_susp_vld_q  (dc_susp_vld_q),
    .dc_susp_die_q  (dc_susp_die_q),
    .dc_susp_cross_q(dc_susp_cross_q)
);
