// bnf_fakeram_1p_model: behavioural simulation model of an ASAP7 fakeram7 one-port macro.
//
// Written for this project from the macro's pin list (the flow treats the macro as a black box).
// ce_in && we_in writes wd_in at addr_in; ce_in && !we_in reads addr_in into rd_out at the
// clock edge. After any other cycle rd_out is scrambled, so a wrapper that relied on the macro
// output holding its value would fail its tests.
module bnf_fakeram_1p_model #(
    parameter int WORDS = 256,
    parameter int BITS  = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(WORDS)-1:0] addr_in,
    input  logic [         BITS-1:0] wd_in,
    output logic [         BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  function automatic logic [BITS-1:0] scramble();
    logic [BITS-1:0] v;
    for (int i = 0; i < BITS; i++) begin
      v[i] = 1'($urandom());
    end
    return v;
  endfunction

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= scramble();
    end
  end

endmodule
