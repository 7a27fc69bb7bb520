// LLR stream into the min-sum decoder: one block column per beat, bit k of the column in
// data[3k+2:3k] as {sign, mag[1:0]}, last on block column N_b - 1 ("LDPC codec: formats and
// algorithms").
interface bnf_tb_llr_if
  import bnf_codec_tb_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                              valid;
  logic                              ready;
  logic            [Z_MAX*LLR_W-1:0] data;
  logic                              last;
  longint unsigned                   cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
