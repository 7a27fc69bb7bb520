// bnf_buf_barrier: write-ordering barrier of the codeword buffer.
//
// Function: on load, one down-counter per write requester takes the number of writes queued in
//   that requester's FIFO (its occupancy, minus a pop in the same cycle); each later pop of that
//   FIFO counts it down. clear is high when every counter is zero, that is when every write that
//   was queued at the load has been granted to its bank. Writes leave a FIFO in order, so the
//   counter never waits for a write queued after the load.
// Use: a read sequencer loads it when a request becomes active and issues only while clear; the
//   free stage loads it when a free enters and releases the slot only while clear.
// Latency: clear reflects a load in the next cycle.
`include "bnf_assert.vh"
module bnf_buf_barrier #(
    parameter integer NWR = 4,
    parameter integer PW  = 3
) (
    // clock and reset
    input  wire              clk,
    input  wire              rst_n,
    // load the counters from the write FIFO occupancies
    input  wire              load,
    input  wire [NWR*PW-1:0] wr_pend,
    input  wire [   NWR-1:0] wr_pop,
    // every counted write granted
    output wire              clear
);
  localparam [PW-1:0] CNT_ZERO = {PW{1'b0}};
  localparam [PW-1:0] CNT_ONE = 1;
  `BNF_ELAB_CHECK(g_chk_nwr, NWR >= 1)
  `BNF_ELAB_CHECK(g_chk_pw, PW >= 1)

  reg [PW-1:0] ba_cnt_q[0:NWR-1];
  reg [PW-1:0] ba_cnt_nxt[0:NWR-1];
  reg [NWR-1:0] ba_zero;

  // Next count per write requester: load, count a pop down, or hold.
  integer i;
  always @* begin
    for (i = 0; i < NWR; i = i + 1) begin
      if (load) begin
        ba_cnt_nxt[i] = wr_pend[i*PW+:PW] - (wr_pop[i] ? CNT_ONE : CNT_ZERO);
      end else if (wr_pop[i] && ba_cnt_q[i] != CNT_ZERO) begin
        ba_cnt_nxt[i] = ba_cnt_q[i] - CNT_ONE;
      end else begin
        ba_cnt_nxt[i] = ba_cnt_q[i];
      end
    end
  end

  integer j;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < NWR; j = j + 1) begin
        ba_cnt_q[j] <= CNT_ZERO;
      end
    end else begin
      for (j = 0; j < NWR; j = j + 1) begin
        ba_cnt_q[j] <= ba_cnt_nxt[j];
      end
    end
  end

  integer k;
  always @* begin
    for (k = 0; k < NWR; k = k + 1) begin
      ba_zero[k] = (ba_cnt_q[k] == CNT_ZERO);
    end
  end

  assign clear = &ba_zero;

endmodule
