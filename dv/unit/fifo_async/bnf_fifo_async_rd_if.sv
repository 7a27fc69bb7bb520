// bnf_fifo_async_rd_if: read-side signals of the asynchronous FIFO testbench.
interface bnf_fifo_async_rd_if #(
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n
);
  logic             valid;
  logic             ready;
  logic [WIDTH-1:0] data;
endinterface
