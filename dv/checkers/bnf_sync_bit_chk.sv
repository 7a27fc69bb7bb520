// bnf_sync_bit_chk: bound checker of bnf_sync_bit.
//
// Checks that q is d delayed by STAGES destination cycles once STAGES cycles have passed since
// reset, and that q is known after reset.
module bnf_sync_bit_chk #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  import bnf_chk_pkg::chk_fail;

  // Checking starts at the first reset: before it the state is random.
  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  int unsigned cycles_since_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < STAGES) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  a_delay :
  assert property (@(posedge clk) disable iff (chk_off) cycles_since_reset >= STAGES |-> q == $past(
      d, STAGES
  ))
  else chk_fail($sformatf("%m: q is not d delayed by %0d cycles", STAGES));

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(q))
  else chk_fail($sformatf("%m: unknown q"));

endmodule

bind bnf_sync_bit bnf_sync_bit_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_bnf_sync_bit_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (d),
    .q    (q)
);
