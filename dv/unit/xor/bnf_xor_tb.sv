// Unit testbench of the cross-die XOR context store bnf_xor_store (the Cross-die XOR parity
// page), with its bound checker. Parameters per configuration (-G): XOR_CTX, AXI_DW, Z_MAX,
// BC_MAX. +test=random|reset|rate selects the test of bnf_xor_test.
module bnf_xor_tb;
  parameter int XOR_CTX = 4;
  parameter int AXI_DW = 128;
  parameter int Z_MAX = 128;
  parameter int BC_MAX = 144;
  localparam int WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam int IW = 2080 / (AXI_DW / 8);

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bnf_xor_tb_if #(
      .XOR_CTX(XOR_CTX),
      .W      (AXI_DW),
      .WORD_W (WORD_W)
  ) vif (
      .clk(clk)
  );

  bnf_xor_store #(
      .XOR_CTX(XOR_CTX),
      .AXI_DW (AXI_DW),
      .Z_MAX  (Z_MAX),
      .BC_MAX (BC_MAX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (vif.rst_n),
      .xa_valid     (vif.xa_valid),
      .xa_ctx       (vif.xa_ctx),
      .xa_sec       (vif.xa_sec),
      .xa_word      (vif.xa_word),
      .xa_data      (vif.xa_data),
      .xa_drop_valid(vif.xa_drop_valid),
      .xa_drop_ctx  (vif.xa_drop_ctx),
      .xr_req_valid (vif.xr_req_valid),
      .xr_req_ready (vif.xr_req_ready),
      .xr_req_ctx   (vif.xr_req_ctx),
      .xr_req_sec   (vif.xr_req_sec),
      .xr_valid     (vif.xr_valid),
      .xr_ready     (vif.xr_ready),
      .xr_data      (vif.xr_data),
      .xr_last      (vif.xr_last),
      .xc_valid     (vif.xc_valid),
      .xc_ctx       (vif.xc_ctx),
      .xs_empty     (vif.xs_empty)
  );

  initial begin : main
    string name;
    bnf_xor_test #(XOR_CTX, AXI_DW, WORD_W, IW) t;
    if (!$value$plusargs("test=%s", name)) name = "random";
    t = new(vif);
    t.run(name);
  end

  initial begin : watchdog
    #50ms;
    $display("TEST FAILED: xor: watchdog");
    $finish;
  end
endmodule
