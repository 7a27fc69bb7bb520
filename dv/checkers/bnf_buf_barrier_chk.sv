// bnf_buf_barrier_chk: bound checker of bnf_buf_barrier.
//
// Checks that a load never counts more pops than queued writes, that without a load the
// counters only count down (a barrier never waits for a write queued after it was loaded) and
// that clear is known.
module bnf_buf_barrier_chk #(
    parameter int NWR = 4,
    parameter int PW  = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              load,
    input logic [NWR*PW-1:0] wr_pend,
    input logic [   NWR-1:0] wr_pop,
    input logic              clear,
    input logic [    PW-1:0] ba_cnt_q[NWR]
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

  logic [NWR*PW-1:0] cnt_flat;

  always_comb begin
    for (int k = 0; k < NWR; k++) cnt_flat[k*PW+:PW] = ba_cnt_q[k];
  end

  for (genvar i = 0; i < NWR; i++) begin : g_wr
    a_pop_of_queued :
    assert property (@(posedge clk) disable iff (chk_off) wr_pop[i] |-> wr_pend[i*PW+:PW] != '0)
    else chk_fail($sformatf("%m: pop of write requester %0d with an empty FIFO", i));

    a_count_down :
    assert property (@(posedge clk) disable iff (chk_off) !load |=> cnt_flat[i*PW+:PW] <= $past(
        cnt_flat[i*PW+:PW]
    ))
    else chk_fail($sformatf("%m: counter %0d rose without a load", i));

    a_count_bound :
    assert property (@(posedge clk) disable iff (chk_off) load |=> cnt_flat[i*PW+:PW] <= $past(
        wr_pend[i*PW+:PW]
    ))
    else chk_fail($sformatf("%m: counter %0d loaded above the FIFO occupancy", i));
  end

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(clear))
  else chk_fail($sformatf("%m: unknown clear"));

endmodule

bind bnf_buf_barrier bnf_buf_barrier_chk #(
    .NWR(NWR),
    .PW (PW)
) u_bnf_buf_barrier_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .load    (load),
    .wr_pend (wr_pend),
    .wr_pop  (wr_pop),
    .clear   (clear),
    .ba_cnt_q(ba_cnt_q)
);
