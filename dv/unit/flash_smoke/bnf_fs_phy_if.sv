// bnf_fs_phy_if: PHY interface of one channel, for the flash smoke test's NAND responder.
interface bnf_fs_phy_if #(
    parameter int D = 4
) (
    input logic clk
);
  logic         cle;
  logic         ale;
  logic         wen;
  logic         ren;
  logic [ 15:0] dout;
  logic [ 15:0] din;
  logic         din_valid;
  logic [D-1:0] ce_n;
  logic [D-1:0] rb_n;
endinterface
