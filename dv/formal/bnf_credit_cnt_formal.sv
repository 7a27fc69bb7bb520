// bnf_credit_cnt_formal: proof wrapper of bnf_credit_cnt for SymbiYosys.
//
// Free take and give every cycle within the legal use (no take alone at zero, no give alone at
// MAX, the checker's a_no_underflow and a_no_overflow, here assumed), reset in the first cycle.
// A reference count follows take and give. Properties, each one immediate assertion (also
// written as concurrent SVA in bnf_credit_cnt_chk): count within [0, MAX], count equal to the
// reference, avail = (count != 0).
module bnf_credit_cnt_formal #(
    parameter MAX  = 5,
    parameter INIT = 3
) (
    input clk,
    input rst_n,
    input take,
    input give
);

  localparam CW = $clog2(MAX + 1);

  wire [CW-1:0] count;
  wire          avail;

  bnf_credit_cnt #(
      .MAX (MAX),
      .INIT(INIT)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .take (take),
      .give (give),
      .count(count),
      .avail(avail)
  );

  reg f_init = 1'b1;
  always @(posedge clk) f_init <= 1'b0;
  always @* if (f_init) assume (!rst_n);

  always @* begin
    if (rst_n && !f_init) begin
      assume (!(take && !give && count == 0));
      assume (!(give && !take && count == MAX));
    end
  end

  reg [CW+1:0] f_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_count <= INIT;
    else f_count <= f_count + give - take;
  end

  always @* begin
    if (rst_n && !f_init) begin
      a_bound : assert (count <= MAX);
      a_count_model : assert (count == f_count);
      a_avail : assert (avail == (count != 0));
    end
  end

endmodule
