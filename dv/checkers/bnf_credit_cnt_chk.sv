// bnf_credit_cnt_chk: bound checker of bnf_credit_cnt.
//
// Checks that no credit is taken at zero and none given at MAX, that count stays within
// [0, MAX], follows take and give, and that avail = (count != 0). The bound and avail properties
// are also proved in dv/formal.
module bnf_credit_cnt_chk #(
    parameter int MAX  = 8,
    parameter int INIT = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     take,
    input logic                     give,
    input logic [$clog2(MAX+1)-1:0] count,
    input logic                     avail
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

  int model_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= INIT;
    end else begin
      model_count <= model_count - (take ? 1 : 0) + (give ? 1 : 0);
    end
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (chk_off) take && !give |-> count != 0)
  else chk_fail($sformatf("%m: credit taken at zero"));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (chk_off) give && !take |-> int'(count) != MAX)
  else chk_fail($sformatf("%m: credit given at MAX = %0d", MAX));

  a_bound :
  assert property (@(posedge clk) disable iff (chk_off) int'(count) <= MAX)
  else chk_fail($sformatf("%m: count %0d above MAX", count));

  a_count_model :
  assert property (@(posedge clk) disable iff (chk_off) int'(count) == model_count)
  else chk_fail($sformatf("%m: count %0d, expected %0d", count, model_count));

  a_avail :
  assert property (@(posedge clk) disable iff (chk_off) avail == (count != 0))
  else chk_fail($sformatf("%m: avail %0b with count %0d", avail, count));

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown({count, avail}))
  else chk_fail($sformatf("%m: unknown count or avail"));

endmodule

bind bnf_credit_cnt bnf_credit_cnt_chk #(
    .MAX (MAX),
    .INIT(INIT)
) u_bnf_credit_cnt_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .take (take),
    .give (give),
    .count(count),
    .avail(avail)
);
