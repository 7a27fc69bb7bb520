// bnf_cc_rotator_test: bnf_rotator against the reference rotation of its definition.
//
// Random circulant sizes (every z_log2 from 0 to log2(Z_MAX)), shifts below Z, data and en;
// directed shifts 0 and Z - 1 for every size. dout must match the rotation of the last en in
// every cycle. A second instance applies the inverse shift (Z - shift) mod Z to the first one's
// output, which must give back the low Z elements of the input.
module bnf_cc_rotator_test #(
    parameter int Z_MAX  = 128,
    parameter int ELEM_W = 1
) (
    input logic clk,
    input logic start
);

  localparam int L = $clog2(Z_MAX);
  localparam int VW = Z_MAX * ELEM_W;
  localparam int CYCLES = 3000;
  typedef bnf_cc_rotator_model#(Z_MAX, ELEM_W) model_t;

  logic                   en;
  logic [$clog2(L+1)-1:0] z_log2;
  logic [          L-1:0] shift;
  logic [         VW-1:0] din;
  logic [         VW-1:0] dout;
  logic                   inv_en;
  logic [$clog2(L+1)-1:0] inv_z_log2;
  logic [          L-1:0] inv_shift;
  logic [         VW-1:0] inv_dout;

  bnf_rotator #(
      .Z_MAX (Z_MAX),
      .ELEM_W(ELEM_W)
  ) u_dut (
      .clk   (clk),
      .en    (en),
      .z_log2(z_log2),
      .shift (shift),
      .din   (din),
      .dout  (dout)
  );

  bnf_rotator #(
      .Z_MAX (Z_MAX),
      .ELEM_W(ELEM_W)
  ) u_inverse (
      .clk   (clk),
      .en    (inv_en),
      .z_log2(inv_z_log2),
      .shift (inv_shift),
      .din   (dout),
      .dout  (inv_dout)
  );

  function automatic logic [VW-1:0] random_vec();
    logic [VW-1:0] v;
    for (int i = 0; i < VW; i++) begin
      v[i] = 1'($urandom());
    end
    return v;
  endfunction

  function automatic logic [VW-1:0] low_elems(logic [VW-1:0] v, int zl);
    logic [VW-1:0] o = '0;
    for (int r = 0; r < (1 << zl); r++) begin
      o[r*ELEM_W+:ELEM_W] = v[r*ELEM_W+:ELEM_W];
    end
    return o;
  endfunction

  initial begin
    logic [VW-1:0] exp;
    logic [VW-1:0] last_din;
    int last_z;
    int last_shift;
    static bit have = 1'b0;
    static int checks = 0;
    en         = 1'b0;
    inv_en     = 1'b0;
    z_log2     = '0;
    shift      = '0;
    din        = '0;
    inv_z_log2 = '0;
    inv_shift  = '0;
    wait (start);
    @(negedge clk);
    // Random rotations, with the directed corners first: shift 0 and Z - 1 for every size.
    for (int c = 0; c < CYCLES + 2 * (L + 1); c++) begin
      int zl;
      int sh;
      if (have) begin
        exp = model_t::rotate(last_din, last_z, last_shift);
        if (dout !== exp) begin
          bnf_cc_result::fail(
              $sformatf("z_log2 %0d shift %0d: dout %h, expected %h", last_z, last_shift, dout, exp
              ));
        end
        checks++;
      end
      if (c < 2 * (L + 1)) begin
        zl = c / 2;
        sh = (c % 2 == 0) ? 0 : (1 << zl) - 1;
      end else begin
        zl = $urandom_range(L);
        sh = $urandom_range((1 << zl) - 1);
      end
      en     = (c < 2 * (L + 1)) || ($urandom_range(9) < 8);
      z_log2 = ($clog2(L + 1))'(zl);
      shift  = L'(sh);
      din    = random_vec();
      @(negedge clk);
      if (en) begin
        have       = 1'b1;
        last_din   = din;
        last_z     = zl;
        last_shift = sh;
      end
    end
    // Inverse: rotating by shift and then by (Z - shift) mod Z gives back the low Z elements.
    en = 1'b0;
    for (int c = 0; c < 200; c++) begin
      automatic int zl = $urandom_range(L);
      automatic int sh = $urandom_range((1 << zl) - 1);
      automatic logic [VW-1:0] v = random_vec();
      en     = 1'b1;
      z_log2 = ($clog2(L + 1))'(zl);
      shift  = L'(sh);
      din    = v;
      @(negedge clk);
      en         = 1'b0;
      inv_en     = 1'b1;
      inv_z_log2 = ($clog2(L + 1))'(zl);
      inv_shift  = L'(((1 << zl) - sh) % (1 << zl));
      @(negedge clk);
      inv_en = 1'b0;
      if (inv_dout !== low_elems(v, zl)) begin
        bnf_cc_result::fail($sformatf("inverse of z_log2 %0d shift %0d does not restore", zl, sh));
      end
      checks++;
    end
    $display("rotator_z%0d_e%0d: %0d rotations checked", Z_MAX, ELEM_W, checks);
    bnf_cc_result::finish($sformatf("rotator_z%0d_e%0d", Z_MAX, ELEM_W));
  end

endmodule
