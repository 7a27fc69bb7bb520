// bnf_common_cells_asap7_tb: top of the RAM wrapper test on the BNF_ASAP7 macro tiling, built
// with BNF_ASAP7 defined and the macro models of dv/common. The sizes tile several rows and
// columns of macros with padded width and a last row only partly used.
module bnf_common_cells_asap7_tb;

  localparam longint WATCHDOG_CYCLES = 200_000;

  logic clk;
  logic start;

  initial begin
    clk = 1'b0;
    forever #1000 clk = ~clk;
  end

  // The generate blocks named here exist only on the macro path, so this also fails the build
  // if the wrappers fell back to flops.
  initial begin
    start = 1'b0;
    $display("ram_asap7: 1p %0dx%0d as %0d x %0d fakeram7_%0dx%0d,", 40, 600,
             u_ram.u_ram_1p.g_macro.ROWS, u_ram.u_ram_1p.g_macro.COLS, u_ram.u_ram_1p.g_macro.MD,
             u_ram.u_ram_1p.g_macro.MW);
    $display("ram_asap7: 2p %0dx%0d as %0d x %0d fakeregfile_%0dx%0d", 70, 150,
             u_ram.u_ram_2p.g_macro.ROWS, u_ram.u_ram_2p.g_macro.COLS, u_ram.u_ram_2p.g_macro.MD,
             u_ram.u_ram_2p.g_macro.MW);
    #1 start = 1'b1;
  end

  initial begin
    static longint cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (bnf_cc_result::errors != 0 || bnf_chk_pkg::chk_errors != 0) begin
        bnf_cc_result::finish("ram_asap7");
      end
      if (cycles > WATCHDOG_CYCLES) begin
        bnf_cc_result::fail("watchdog: no result");
        bnf_cc_result::finish("ram_asap7");
      end
    end
  end

  bnf_cc_ram_test #(
      .W1  (40),
      .D1  (600),
      .W2  (70),
      .D2  (150),
      .NAME("ram_asap7")
  ) u_ram (
      .clk  (clk),
      .start(start)
  );

endmodule
