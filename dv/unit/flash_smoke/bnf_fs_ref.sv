// bnf_fs_ref: reference functions of the flash smoke test, written from the page
// "LDPC codec: formats and algorithms":
// CRC-32 as zlib computes it, the randomizer sequence and the codeword column layout.
class bnf_fs_ref;

  // zlib CRC-32 (reflected polynomial 0xEDB88320, initial 0xFFFFFFFF, final inversion) of the
  // first n bytes.
  static function bit [31:0] crc32(input bit [7:0] data[], input int n);
    bit [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < n; i++) begin
      c = c ^ {24'h0, data[i]};
      for (int k = 0; k < 8; k++) begin
        c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      end
    end
    return ~c;
  endfunction

  // Randomizer mask of n bytes for a codeword: a 23-bit Fibonacci LFSR, x^23 + x^18 + 1, output
  // s[22] then s <= {s[21:0], s[22] ^ s[17]}; seed = RAND_SEED ^ {row, cw}, zero replaced by 1.
  // Codeword bit b (byte b/8, bit b%8) takes output b.
  static function void prbs_mask(input bit [22:0] rand_seed, input bit [19:0] row,
                                 input bit [2:0] cw, input int n, ref bit [7:0] mask[]);
    bit [22:0] s;
    bit        o;
    s = rand_seed ^ {row, cw};
    if (s == 23'h0) s = 23'h1;
    mask = new[n];
    for (int i = 0; i < n; i++) begin
      mask[i] = 8'h00;
      for (int k = 0; k < 8; k++) begin
        o = s[22];
        s = {s[21:0], s[22] ^ s[17]};
        mask[i][k] = o;
      end
    end
  endfunction

  // Bytes per codeword: N_b << (z_log2 - 3).
  static function int cw_bytes(input int n_b, input int z_log2);
    return n_b << (z_log2 - 3);
  endfunction

  // A codeword: 2,076 random bytes, their CRC-32 (least significant byte first, bytes
  // 2076..2079), random parity up to nbytes; corrupt = 1 flips one data bit after the CRC.
  static function void make_cw(input int nbytes, input bit corrupt, ref bit [7:0] cw[]);
    bit [31:0] crc;
    cw = new[nbytes];
    for (int i = 0; i < nbytes; i++) cw[i] = 8'($urandom);
    crc = crc32(cw, 2076);
    for (int i = 0; i < 4; i++) cw[2076+i] = crc[8*i+:8];
    if (corrupt) cw[100] = cw[100] ^ 8'h10;
  endfunction

endclass
