// fakeram7_2048x39: simulation model of the ASAP7 macro of this name (2048 words of 39 bits, one
// port), for simulating the BNF_ASAP7 mapping of bnf_ram_1p. Pins as in the macro abstract.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  bnf_fakeram_1p_model #(
      .WORDS(2048),
      .BITS (39)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
