// bnf_ctl_if: resets, scan mode, interrupts and the core cycle counter of the harness.
//
// The environment drives the resets (rst_n and every phy_rst_n together, as bnf_top requires)
// and test_mode, and reads the interrupts and the cycle count through the clocking block.
interface bnf_ctl_if (
    input logic clk
);

  import bnf_tb_cfg_pkg::*;

  logic                         rst_n;
  logic            [NUM_CH-1:0] phy_rst_n;
  logic                         test_mode;
  logic                         irq_cmpl;
  logic                         irq_err;
  longint unsigned              cycle;  // core cycles since time 0

  // Power-on: the resets start high with test_mode on, and the environment drives them low
  // right after time 0 and then test_mode off, before the first clock edge. From a random
  // initial state a reset that starts low has no falling edge; and a reset synchronizer whose
  // random output starts low gives the flops behind it none either, so they would keep their
  // random value until the first clock edge. With test_mode on, each synchronizer passes the
  // falling edge straight through to every flop behind it; when test_mode falls its own flops
  // are already reset.
  initial begin
    rst_n = 1'b1;
    phy_rst_n = '1;
    test_mode = 1'b1;
  end

  clocking cb @(posedge clk);
    default input #1step output #0.1;
    input irq_cmpl, irq_err, cycle;
  endclocking

endinterface
