// bnf_cc_rotator_model: reference of the circulant rotator, from its definition: for
// Z = 2**z_log2, output element r is input element (r + shift) mod Z for r < Z, zero above.
class bnf_cc_rotator_model #(
    int Z_MAX  = 128,
    int ELEM_W = 1
);
  static function logic [Z_MAX*ELEM_W-1:0] rotate(logic [Z_MAX*ELEM_W-1:0] din, int z_log2,
                                                  int shift);
    logic [Z_MAX*ELEM_W-1:0] o = '0;
    int z = 1 << z_log2;
    for (int r = 0; r < z; r++) begin
      o[r*ELEM_W+:ELEM_W] = din[((r+shift)%z)*ELEM_W+:ELEM_W];
    end
    return o;
  endfunction
endclass
