// bnf_regs_cnt_chk: bound checker of bnf_regs_cnt.
//
// CYCLES_LO advances by one every cycle (zero after a clear); the die error counts never fall
// except at a clear, and move by at most one byte by one per event.
module bnf_regs_cnt_chk #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             perf_clear,
    input logic [                     31:0] pc_cyc_lo_q,
    input logic [NUM_CH*DIES_PER_CH*32-1:0] pc_die_err_q
);

  import bnf_chk_pkg::chk_fail;

  localparam int NUM_DIES = NUM_CH * DIES_PER_CH;

  a_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 pc_cyc_lo_q == ($past(
      perf_clear
  ) ? 32'd0 : $past(
      pc_cyc_lo_q
  ) + 32'd1))
  else chk_fail($sformatf("%m: CYCLES_LO did not advance by one"));

  for (genvar d = 0; d < NUM_DIES; d++) begin : g_die
    for (genvar k = 0; k < 4; k++) begin : g_kind
      a_die_err :
      assert property (@(posedge clk) disable iff (!rst_n) ##1 !$past(
          perf_clear
      ) |-> pc_die_err_q[d*32+k*8+:8] == $past(
          pc_die_err_q[d*32+k*8+:8]
      ) || pc_die_err_q[d*32+k*8+:8] == $past(
          pc_die_err_q[d*32+k*8+:8]
      ) + 8'd1)
      else chk_fail($sformatf("%m: die %0d counter %0d moved by more than one", d, k));
    end
  end

endmodule

bind bnf_regs_cnt bnf_regs_cnt_chk #(
    .NUM_CH     (NUM_CH),
    .DIES_PER_CH(DIES_PER_CH)
) u_bnf_regs_cnt_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .perf_clear  (perf_clear),
    .pc_cyc_lo_q (pc_cyc_lo_q),
    .pc_die_err_q(pc_die_err_q)
);
