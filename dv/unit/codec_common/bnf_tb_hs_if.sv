// A valid/ready handshake with a packed payload: the job and result ports of the codec units.
// The tb top maps the unit's named payload fields onto payload bits (field offsets in the unit's
// testbench package).
interface bnf_tb_hs_if (
    input logic clk,
    input logic rst_n
);
  logic                   valid;
  logic                   ready;
  logic            [63:0] payload;
  longint unsigned        cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
