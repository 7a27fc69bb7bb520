// bnf_prbs_chk: bound checker of bnf_prbs.
//
// Keeps a bit-serial model of the sequence (s <= {s[21:0], s[22] ^ s[17]}, output s[22]) from the
// same load, seed and en, and checks in every cycle that out holds the model's next W bits and
// that the internal state is never zero.
module bnf_prbs_chk #(
    parameter int W = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         load,
    input logic [ 22:0] seed,
    input logic         en,
    input logic [W-1:0] out,
    input logic [ 22:0] pr_state_q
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

  logic [ 22:0] ref_state;
  logic [W-1:0] ref_out;
  logic [ 22:0] ref_adv;

  always_comb begin
    ref_adv = ref_state;
    for (int k = 0; k < W; k++) begin
      ref_out[k] = ref_adv[22];
      ref_adv    = {ref_adv[21:0], ref_adv[22] ^ ref_adv[17]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_state <= 23'h1;
    end else if (seen_reset) begin
      if (out !== ref_out) begin
        chk_fail($sformatf("%m: out %h, expected %h", out, ref_out));
      end
      if (load) begin
        ref_state <= (seed == 23'h0) ? 23'h1 : seed;
      end else if (en) begin
        ref_state <= ref_adv;
      end
    end
  end

  a_state_nonzero :
  assert property (@(posedge clk) disable iff (chk_off) pr_state_q != 23'h0)
  else chk_fail($sformatf("%m: LFSR state is zero"));

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(out))
  else chk_fail($sformatf("%m: unknown out"));

endmodule

bind bnf_prbs bnf_prbs_chk #(
    .W(W)
) u_bnf_prbs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (load),
    .seed      (seed),
    .en        (en),
    .out       (out),
    .pr_state_q(pr_state_q)
);
