// fakeram7_256x256: the project's simulation model of the ASAP7 fakeram7_256x256 macro (256 words
// of 256 bits, one read/write port), for the gate-level run only; pins as in the macro's
// Liberty and LEF views. Behaviour and X rules: bnf_gls_ram_1rw.
`timescale 1ns / 1ps

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  bnf_gls_ram_1rw #(
      .WORDS(256),
      .BITS (256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
