// bnf_rst_sync_chk: bound checker of bnf_rst_sync.
//
// Checks that rst_n_out is low at every clock edge while rst_n_in is low, that it rises exactly
// on the STAGES-th clock edge after rst_n_in rises, that test_mode passes rst_n_in through, and
// that rst_n_out is known. Checking starts at the first reset the checker sees.
module bnf_rst_sync_chk #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_n_in,
    input logic test_mode,
    input logic rst_n_out
);

  import bnf_chk_pkg::chk_fail;

  logic        seen_reset;
  int unsigned edges_since_release;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      seen_reset          <= 1'b1;
      edges_since_release <= 0;
    end else if (edges_since_release < STAGES + 1) begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  a_assert :
  assert property (@(posedge clk) seen_reset && !test_mode && !rst_n_in |-> !rst_n_out)
  else chk_fail($sformatf("%m: rst_n_out high while rst_n_in is low"));

  a_release :
  assert property (@(posedge clk) seen_reset && !test_mode && rst_n_in
      |-> rst_n_out == (edges_since_release >= STAGES))
  else
    chk_fail($sformatf(
             "%m: rst_n_out %0b after %0d edges, release expected after %0d",
             rst_n_out,
             edges_since_release,
             STAGES
             ));

  a_test_mode :
  assert property (@(posedge clk) test_mode |-> rst_n_out == rst_n_in)
  else chk_fail($sformatf("%m: test_mode does not pass rst_n_in through"));

  a_no_x :
  assert property (@(posedge clk) seen_reset |-> !$isunknown(rst_n_out))
  else chk_fail($sformatf("%m: unknown rst_n_out"));

endmodule

bind bnf_rst_sync bnf_rst_sync_chk #(
    .STAGES(STAGES)
) u_bnf_rst_sync_chk (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .test_mode(test_mode),
    .rst_n_out(rst_n_out)
);
