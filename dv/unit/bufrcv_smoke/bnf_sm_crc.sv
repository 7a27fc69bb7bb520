// bnf_sm_crc: CRC-32 reference of the smoke test, written bit by bit from the definition
// (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final inversion), independent of
// the RTL's matrix form.
class bnf_sm_crc;
  static function bit [31:0] crc32(const ref byte unsigned b[], input int n);
    bit [31:0] c;
    c = 32'hFFFFFFFF;
    for (int i = 0; i < n; i++) begin
      c ^= {24'h0, b[i]};
      for (int k = 0; k < 8; k++) begin
        c = c[0] ? ((c >> 1) ^ 32'hEDB88320) : (c >> 1);
      end
    end
    return ~c;
  endfunction
endclass
