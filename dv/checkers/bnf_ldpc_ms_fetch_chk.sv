// bnf_ldpc_ms_fetch_chk: bound checker of bnf_ldpc_ms_fetch (entry FIFOs and the table port).
//
// Checks the entry FIFO bounds (no push into a full FIFO, no pop of an empty one), that no
// table read is issued while the broadcast owns the port, and that a stopped context holds no
// entries.
module bnf_ldpc_ms_fetch_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] fe_run,
    input logic [1:0] fe_pop,
    input logic [1:0] fe_avail,
    input logic       ct_rd_en,
    input logic       ct_rd_block,
    input logic [2:0] cnt0,
    input logic [2:0] cnt1,
    input logic       push0,
    input logic       push1
);

  import bnf_chk_pkg::chk_fail;

  localparam int FIFO_D = 4;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_bound :
  assert property (@(posedge clk) disable iff (chk_off)
      int'(cnt0) <= FIFO_D && int'(cnt1) <= FIFO_D)
  else chk_fail($sformatf("%m: entry FIFO count %0d / %0d above depth", cnt0, cnt1));

  a_no_push_full0 :
  assert property (@(posedge clk) disable iff (chk_off) push0 && !fe_pop[0] |-> int'(cnt0) < FIFO_D)
  else chk_fail($sformatf("%m: push into the full FIFO of context 0"));

  a_no_push_full1 :
  assert property (@(posedge clk) disable iff (chk_off) push1 && !fe_pop[1] |-> int'(cnt1) < FIFO_D)
  else chk_fail($sformatf("%m: push into the full FIFO of context 1"));

  a_pop_avail :
  assert property (@(posedge clk) disable iff (chk_off) (fe_pop & ~fe_avail) == 2'b00)
  else chk_fail($sformatf("%m: pop of an empty entry FIFO"));

  a_block :
  assert property (@(posedge clk) disable iff (chk_off) !(ct_rd_en && ct_rd_block))
  else chk_fail($sformatf("%m: table read while the broadcast owns the port"));

  a_stopped_empty0 :
  assert property (@(posedge clk) disable iff (chk_off) !fe_run[0] |=> !fe_avail[0])
  else chk_fail($sformatf("%m: stopped context 0 keeps entries"));

  a_stopped_empty1 :
  assert property (@(posedge clk) disable iff (chk_off) !fe_run[1] |=> !fe_avail[1])
  else chk_fail($sformatf("%m: stopped context 1 keeps entries"));

endmodule

bind bnf_ldpc_ms_fetch bnf_ldpc_ms_fetch_chk u_bnf_ldpc_ms_fetch_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fe_run     (fe_run),
    .fe_pop     (fe_pop),
    .fe_avail   (fe_avail),
    .ct_rd_en   (ct_rd_en),
    .ct_rd_block(ct_rd_block),
    .cnt0       (fe_cnt_q[0]),
    .cnt1       (fe_cnt_q[1]),
    .push0      (g_ctx[0].fe_push),
    .push1      (g_ctx[1].fe_push)
);
