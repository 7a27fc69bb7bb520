// fakeram7_256x32: simulation model of the ASAP7 macro of this name (256 words of 32 bits, one
// port), for simulating the BNF_ASAP7 mapping of bnf_ram_1p. Pins as in the macro abstract.
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  bnf_fakeram_1p_model #(
      .WORDS(256),
      .BITS (32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
