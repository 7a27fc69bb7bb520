// bnf_arb_rr_formal: proof wrapper of bnf_arb_rr for SymbiYosys.
//
// Free requests and adv every cycle, reset in the first cycle. Per requester, a counter of the
// grants to others while it keeps requesting. Properties, each one immediate assertion (also
// written as concurrent SVA in bnf_arb_rr_chk): gnt one-hot or zero, only to a requester, some
// grant whenever there is a request, gnt_idx agrees with gnt, and no requester sees N grants to
// others before its own.
module bnf_arb_rr_formal #(
    parameter N = 4
) (
    input         clk,
    input         rst_n,
    input [N-1:0] req,
    input         adv
);

  localparam IW = $clog2(N);

  wire [ N-1:0] gnt;
  wire [IW-1:0] gnt_idx;

  bnf_arb_rr #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .gnt    (gnt),
      .gnt_idx(gnt_idx),
      .adv    (adv)
  );

  reg f_init = 1'b1;
  always @(posedge clk) f_init <= 1'b0;
  always @* if (f_init) assume (!rst_n);

  wire [N-1:0] idx_onehot = {{(N - 1) {1'b0}}, 1'b1} << gnt_idx;

  always @* begin
    if (rst_n && !f_init) begin
      a_onehot0 : assert ((gnt & (gnt - 1'b1)) == 0);
      a_gnt_to_req : assert ((gnt & ~req) == 0);
      a_gnt_if_req : assert ((req != 0) == (gnt != 0));
      a_gnt_idx : assert (gnt == 0 || gnt == idx_onehot);
    end
  end

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_fair
      // a_no_starvation for requester i
      reg [IW:0] f_wait;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) f_wait <= 0;
        else if (!req[i] || (adv && gnt[i])) f_wait <= 0;
        else if (adv && gnt != 0) f_wait <= f_wait + 1'b1;
      end
      always @* begin
        if (rst_n && !f_init) begin
          assert (f_wait < N);
        end
      end
    end
  endgenerate

endmodule
