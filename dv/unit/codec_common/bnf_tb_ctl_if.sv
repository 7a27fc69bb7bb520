// Testbench control interface of a codec unit: reset, configuration inputs (packed, sliced by
// the tb top), performance counters, the code-busy outputs and a per-context abort map (bit c
// aborts the job of context c; zero unless a test drives it) and the unit's code-reject flags.
interface bnf_tb_ctl_if (
    input logic clk
);
  logic                    rst_n;
  logic            [127:0] cfg;
  logic                    perf_clear;
  logic            [ 31:0] perf_used;
  logic            [ 31:0] perf_offered;
  logic            [  3:0] code_busy;
  logic            [127:0] abort_map = '0;
  logic            [  3:0] code_reject;  // codes the unit's code-table copy rejected
  longint unsigned         cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
