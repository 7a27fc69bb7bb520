// bnf_rotator_chk: bound checker of bnf_rotator.
//
// Checks the input range on en (z_log2 <= log2(Z_MAX), shift < Z) and compares dout with a
// reference rotation computed here element by element: after an en, dout must equal it in every
// cycle until the next en. The cell has no reset, so checking starts two clock edges into the
// simulation.
module bnf_rotator_chk #(
    parameter int Z_MAX  = 128,
    parameter int ELEM_W = 1
) (
    input logic                               clk,
    input logic                               en,
    input logic [$clog2($clog2(Z_MAX)+1)-1:0] z_log2,
    input logic [          $clog2(Z_MAX)-1:0] shift,
    input logic [           Z_MAX*ELEM_W-1:0] din,
    input logic [           Z_MAX*ELEM_W-1:0] dout
);

  import bnf_chk_pkg::chk_fail;

  localparam int L = $clog2(Z_MAX);

  logic [1:0] warm_q;

  initial warm_q = 2'd0;
  logic active;
  logic exp_known;
  logic [Z_MAX*ELEM_W-1:0] exp_dout;

  assign active = (warm_q == 2'd2);

  function automatic logic [Z_MAX*ELEM_W-1:0] rotate(input logic [Z_MAX*ELEM_W-1:0] v,
                                                     input int unsigned z, input int unsigned s);
    logic [Z_MAX*ELEM_W-1:0] o;
    o = '0;
    for (int unsigned r = 0; r < z; r++) begin
      o[r*ELEM_W+:ELEM_W] = v[((r+s)%z)*ELEM_W+:ELEM_W];
    end
    return o;
  endfunction

  always @(posedge clk) begin
    if (!active) begin
      warm_q    <= warm_q + 2'd1;
      exp_known <= 1'b0;
    end else begin
      if (exp_known && dout !== exp_dout) begin
        chk_fail($sformatf("%m: dout differs from the reference rotation"));
      end
      if (en) begin
        exp_known <= (int'(z_log2) <= L);
        exp_dout  <= rotate(din, 1 << z_log2, int'(shift));
      end
    end
  end

  a_z_range :
  assert property (@(posedge clk) active && en |-> int'(z_log2) <= L)
  else chk_fail($sformatf("%m: z_log2 %0d above %0d", z_log2, L));

  a_shift_range :
  assert property (@(posedge clk) active && en && int'(z_log2) <= L |-> int'(shift) < (1 << z_log2))
  else chk_fail($sformatf("%m: shift %0d not below Z = %0d", shift, 1 << z_log2));

  a_ctrl_known :
  assert property (@(posedge clk) active |-> !$isunknown(
      en
  ) && (!en || !$isunknown(
      {z_log2, shift}
  )))
  else chk_fail($sformatf("%m: unknown en, z_log2 or shift"));

endmodule

bind bnf_rotator bnf_rotator_chk #(
    .Z_MAX (Z_MAX),
    .ELEM_W(ELEM_W)
) u_bnf_rotator_chk (
    .clk   (clk),
    .en    (en),
    .z_log2(z_log2),
    .shift (shift),
    .din   (din),
    .dout  (dout)
);
