// APB4 completer port of the register file as driven by the codec unit testbenches' APB driver
// ("Interfaces"; register map in "Registers").
interface bnf_tb_apb_if (
    input logic clk,
    input logic rst_n
);
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic            [15:0] paddr;
  logic            [31:0] pwdata;
  logic            [ 3:0] pstrb;
  logic            [31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  longint unsigned        cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
