// Signals of the XOR context store unit testbench (bnf_xor_tb): accumulate pulses, readout
// request and words, clears, drop reports and reset.
interface bnf_xor_tb_if #(
    parameter int XOR_CTX = 4,
    parameter int W = 128,
    parameter int WORD_W = 10
) (
    input logic clk
);
  logic                 rst_n;
  logic                 xa_valid;
  logic [          3:0] xa_ctx;
  logic [          2:0] xa_sec;
  logic [   WORD_W-1:0] xa_word;
  logic [        W-1:0] xa_data;
  logic                 xa_drop_valid;
  logic [          3:0] xa_drop_ctx;
  logic                 xr_req_valid;
  logic                 xr_req_ready;
  logic [          3:0] xr_req_ctx;
  logic [          2:0] xr_req_sec;
  logic                 xr_valid;
  logic                 xr_ready;
  logic [        W-1:0] xr_data;
  logic                 xr_last;
  logic                 xc_valid;
  logic [          3:0] xc_ctx;
  logic [XOR_CTX*8-1:0] xs_empty;
endinterface
