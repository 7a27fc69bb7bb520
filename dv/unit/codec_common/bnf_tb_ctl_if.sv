// Testbench control interface of a codec unit: reset, configuration inputs (packed, sliced by
// the tb top), performance counters and the code-busy outputs.
interface bnf_tb_ctl_if (
    input logic clk
);
  logic                    rst_n;
  logic            [127:0] cfg;
  logic                    perf_clear;
  logic            [ 31:0] perf_used;
  logic            [ 31:0] perf_offered;
  logic            [  3:0] code_busy;
  longint unsigned         cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
