// bnf_apb_if: APB4 bus between the testbench's APB driver (master) and bnf_top (slave).
//
// The driver uses the clocking block: outputs change shortly after the rising edge of clk,
// inputs are sampled just before it.
interface bnf_apb_if (
    input logic clk
);

  logic [15:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(posedge clk);
    default input #1step output #0.1;
    output paddr, psel, penable, pwrite, pwdata, pstrb, pprot;
    input prdata, pready, pslverr;
  endclocking

endinterface
