// bnf_rotator: registered cyclic rotator of the low Z = 2**z_log2 elements of a vector.
//
// Function: element r of dout is element (r + shift) mod Z of din for r < Z, zero for r >= Z;
//   dout updates only in a cycle with en. shift < Z and z_log2 <= log2(Z_MAX) are required
//   (checker). The inverse rotation uses shift' = (Z - shift) mod Z.
// Structure: the low Z elements are first replicated across the full Z_MAX vector (element j
//   takes element j mod Z; one AND-OR level selected by the one-hot decode of z_log2), so that a
//   full-width rotation by shift gives the rotation modulo Z; the rotation is log2(Z_MAX) levels
//   of 2:1 multiplexers, one per shift bit; elements at and above Z are then masked to zero.
// Timing: one clock stage. Data path: AND-OR replicate, log2(Z_MAX) 2:1 multiplexer levels
//   (7 at Z_MAX = 128), AND mask, register; the z_log2 decode runs in parallel with the first
//   levels. This is the architecture's one-stage rotator budget at 500 MHz.
// Latency: one cycle (dout is registered, no reset: a datapath register with enable).
`include "bnf_assert.vh"

module bnf_rotator #(
    parameter integer Z_MAX  = 128,
    parameter integer ELEM_W = 1
) (
    // clock and enable
    input  wire                               clk,
    input  wire                               en,
    // circulant size and shift
    input  wire [$clog2($clog2(Z_MAX)+1)-1:0] z_log2,
    input  wire [          $clog2(Z_MAX)-1:0] shift,
    // data
    input  wire [           Z_MAX*ELEM_W-1:0] din,
    output wire [           Z_MAX*ELEM_W-1:0] dout
);

  localparam integer L = $clog2(Z_MAX);
  localparam integer VW = Z_MAX * ELEM_W;
  localparam integer ZLW = $clog2(L + 1);

  `BNF_ELAB_CHECK(g_chk_z_max, Z_MAX >= 2 && (1 << L) == Z_MAX)
  `BNF_ELAB_CHECK(g_chk_elem_w, ELEM_W >= 1)

  reg  [VW-1:0] rt_dout_q;
  wire [  31:0] rt_z_ext;

  assign rt_z_ext = {{(32 - ZLW) {1'b0}}, z_log2};

  // One-hot decode of z_log2.
  function [L:0] f_zsel(input [31:0] z);
    integer m;
    begin
      for (m = 0; m <= L; m = m + 1) begin
        f_zsel[m] = (z == m);
      end
    end
  endfunction

  // The mask of the elements below Z.
  function [Z_MAX-1:0] f_keep(input [31:0] z);
    integer m;
    integer j;
    reg [L:0] zsel;
    begin
      zsel = f_zsel(z);
      for (j = 0; j < Z_MAX; j = j + 1) begin
        f_keep[j] = 1'b0;
        for (m = 0; m <= L; m = m + 1) begin
          if ((1 << m) > j) begin
            f_keep[j] = f_keep[j] | zsel[m];
          end
        end
      end
    end
  endfunction

  // Replicate: element j takes element j mod Z. Below Z it is element j itself; above, the
  // source depends on Z, one AND term per candidate circulant size.
  function [VW-1:0] f_replicate(input [VW-1:0] v, input [31:0] z);
    integer k;
    integer n;
    reg [L:0] zsel;
    reg [Z_MAX-1:0] keep;
    begin
      zsel = f_zsel(z);
      keep = f_keep(z);
      for (k = 0; k < Z_MAX; k = k + 1) begin
        f_replicate[k*ELEM_W+:ELEM_W] = {ELEM_W{keep[k]}} & v[k*ELEM_W+:ELEM_W];
        for (n = 0; n < L; n = n + 1) begin
          if ((1 << n) <= k) begin
            f_replicate[k*ELEM_W+:ELEM_W] = f_replicate[k*ELEM_W+:ELEM_W] |
                ({ELEM_W{zsel[n]}} & v[(k&((1<<n)-1))*ELEM_W+:ELEM_W]);
          end
        end
      end
    end
  endfunction

  // Rotate the full vector: level b moves element r + 2**b to r when shift[b] is set.
  function [VW-1:0] f_rotate(input [VW-1:0] v, input [L-1:0] s);
    integer b;
    begin
      f_rotate = v;
      for (b = 0; b < L; b = b + 1) begin
        if (s[b]) begin
          f_rotate = (f_rotate >> ((1 << b) * ELEM_W)) | (f_rotate << (VW - (1 << b) * ELEM_W));
        end
      end
    end
  endfunction

  // Mask the elements at and above Z.
  function [VW-1:0] f_mask(input [VW-1:0] v, input [Z_MAX-1:0] keep);
    integer r;
    begin
      for (r = 0; r < Z_MAX; r = r + 1) begin
        f_mask[r*ELEM_W+:ELEM_W] = {ELEM_W{keep[r]}} & v[r*ELEM_W+:ELEM_W];
      end
    end
  endfunction

  // The replicate, rotate and mask steps are the register's next-state logic, written as
  // functions called under the enable: the logic is the same as combinational blocks feeding
  // the enabled register, and a cycle-based simulator evaluates it only in cycles with en.
  always @(posedge clk) begin
    if (en) begin
      rt_dout_q <= f_mask(f_rotate(f_replicate(din, rt_z_ext), shift), f_keep(rt_z_ext));
    end
  end

  assign dout = rt_dout_q;

endmodule
