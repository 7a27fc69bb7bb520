// Code-table broadcast as driven by the code-table loader ("LDPC codec: formats and algorithms",
// "Codec unit ports").
interface bnf_tb_ctab_if
  import bnf_codec_tb_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                          wr_valid;
  logic            [ CODE_W-1:0] wr_code;
  logic            [CTAB_AW-1:0] wr_addr;
  logic            [       31:0] wr_data;
  longint unsigned               cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
