// fakeram7_64x25: simulation model of the ASAP7 macro of this name (64 words of 25 bits, one
// port), for simulating the BNF_ASAP7 mapping of bnf_ram_1p. Pins as in the macro abstract.
module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  bnf_fakeram_1p_model #(
      .WORDS(64),
      .BITS (25)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
