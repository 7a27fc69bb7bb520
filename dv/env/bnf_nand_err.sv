// bnf_nand_err: the read-error pattern of the NAND die model.
//
// ERR_RELIAB: every stored bit b has a cell voltage V = (1 - 2b) + sigma * g, g a standard
// normal value made from a hash of (seed, die, row, bit); a read at read offset o (the signed
// first byte of the read-offset feature) compares V with the reference v = (o - opt) * step and
// returns 1 when V < v (bit 1 is the low state, as the codec page's soft channel). The bit's
// reliability is its distance from the reference: the errors are fewest at the page's optimum
// offset opt (opt_default, or per page with set_optimum) and grow as the offset moves away,
// and reads at neighbouring offsets disagree on the weak bits, so a soft read (centre, lower,
// higher reference) carries soft information. ERR_FIXED flips exactly fixed_n[o] bits in every
// codeword region (region_bytes) at offset o, at hashed positions (the same first positions at
// every offset); ERR_ZERO flips nothing. The die model and the reference model call the same
// function with the same stored bytes.
//
// Drift (read-level tracking): set_drift gives every cell of one die and block group (row[19:16])
// a voltage offset that adds to V, so the valley between the two states, and with it the offset
// with the fewest errors, moves by drift / step offset steps; drift_of reads it (0 unless set:
// the model is then the same bit for bit as without drift). ERR_FIXED and ERR_ZERO ignore it.
// ones() is the ones count of the raw bits a read returns (stored bits XOR flips).
// optimum_cells() is the offset with the fewest raw bit errors of a byte range, counted from
// the cells at every offset of a range (the optimum of a drifted group as the cells give it).
//
// Per page, set_sigma gives the page its own cell noise (a worn page: errors at every offset),
// and add_xor adds a fixed pattern to the cells of one byte range of a page (the cells hold the
// programmed bits XOR the pattern, before the read errors): a valid non-zero codeword added
// this way leaves the syndrome zero while the CRC-32 no longer matches.
//
// Per die, set_die_fail marks the die failed. DF_UNCORR replaces the error pattern of every
// read of the die, whatever the mode: each bit is inverted with probability one half, from a
// hash of (die, row, read offset, bit), so every codeword reads as noise far beyond every
// decoder tier and each offset of the retry ladder and the soft read reads other noise; erased
// pages too. DF_STUCK is the die model's (every array operation stuck busy until a die reset);
// it adds no read errors. The reference model reads the same modes.
class bnf_nand_err;

  bnf_err_mode_e mode;
  int unsigned   seed;
  real           sigma;  // cell noise, in units of the distance of a state from the centre
  real           step;  // reference move per offset step
  int            opt_default;
  int            opt_page[longint];  // key: die << 20 | row
  int            fixed_n[int];  // offset -> errors per codeword region
  int            region_bytes;

  // Per page (key die << 20 | row): cell noise, and patterns added to the cells by first byte
  real           sigma_page[longint];
  byte unsigned  xor_pat[longint][int]                                                     [];
  // Per die and block group (key die << 4 | group): cell voltage drift
  real           drift[int];
  // Failed dies (die -> mode; a die not in the table works)
  bnf_die_fail_e die_fail[int];

  function new(int unsigned seed);
    this.seed    = seed;
    mode         = ERR_ZERO;
    sigma        = 0.30;
    step         = 0.10;
    opt_default  = 0;
    region_bytes = 2304;
  endfunction

  function int unsigned hash(int unsigned a, int unsigned b, int unsigned c);
    int unsigned x;
    x = seed ^ (a * 32'h9E37_79B1) ^ (b * 32'h85EB_CA77) ^ (c * 32'hC2B2_AE3D);
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // Standard normal value of a cell (Box-Muller on two hashes of its position).
  function real gauss(int die, int row, int bitn);
    real u1;
    real u2;
    u1 = (real'(hash(die, row, bitn)) + 0.5) / 4294967296.0;
    u2 = real'(hash(die ^ 32'h5bd1_e995, row, bitn)) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function void set_sigma(int die, int row, real s);
    sigma_page[(longint'(die)<<20)|row] = s;
  endfunction

  function real sigma_of(int die, int row);
    longint k;
    k = (longint'(die) << 20) | row;
    return sigma_page.exists(k) ? sigma_page[k] : sigma;
  endfunction

  // The cells of page bytes [byte_lo, byte_lo + pat.size()) hold the stored bits XOR pat.
  function void add_xor(int die, int row, int byte_lo, const ref byte unsigned pat[]);
    xor_pat[(longint'(die)<<20)|row][byte_lo] = pat;
  endfunction

  // What the cells of bytes [byte_lo, byte_lo + data.size()) hold: data (the stored bytes) with
  // every pattern of add_xor that overlaps the range applied.
  function void cells(int die, int row, int byte_lo, ref byte unsigned data[]);
    longint k;
    k = (longint'(die) << 20) | row;
    if (!xor_pat.exists(k)) return;
    foreach (xor_pat[k][lo]) begin
      for (int i = 0; i < xor_pat[k][lo].size(); i++) begin
        int b;
        b = lo + i - byte_lo;
        if (b >= 0 && b < data.size()) data[b] ^= xor_pat[k][lo][i];
      end
    end
  endfunction

  function void set_drift(int die, int grp, real d);
    drift[(die<<4)|(grp&15)] = d;
  endfunction

  function real drift_of(int die, int row);
    int k;
    k = (die << 4) | ((row >> 16) & 15);
    return drift.exists(k) ? drift[k] : 0.0;
  endfunction

  // Offset with the fewest errors of a page: the optimum moved by the block group's drift, in
  // whole offset steps (rounded to the nearest).
  function int optimum_drift(int die, int row);
    real d;
    d = drift_of(die, row) / step;
    return optimum(die, row) + ((d >= 0.0) ? int'($floor(d + 0.5)) : -int'($floor(-d + 0.5)));
  endfunction

  // Offset in [lo, hi] with the fewest raw bit errors of a read of page bytes
  // [byte_lo, byte_lo + data.size()), data holding the stored bytes of that range: the errors
  // are counted from the cells (flips) at every offset, the lowest offset of the fewest taken.
  // The read-level sweep tests take it as the optimum of a drifted block group, independently
  // of the ones counts and of the valley search.
  function int optimum_cells(int die, int row, int byte_lo, const ref byte unsigned data[],
                             input int lo, input int hi, output int nerr);
    int best;
    best = lo;
    nerr = -1;
    for (int o = lo; o <= hi; o++) begin
      int pos[$];
      flips(die, row, o, byte_lo, data.size(), data, pos);
      if (nerr < 0 || pos.size() < nerr) begin
        nerr = pos.size();
        best = o;
      end
    end
    return best;
  endfunction

  // Ones of the raw bits a read at offset returns for bytes [byte_lo, byte_lo + nbytes); data
  // holds the stored bytes of that range.
  function int ones(int die, int row, int offset, int byte_lo, int nbytes,
                    const ref byte unsigned data[]);
    int pos[$];
    int n;
    n = 0;
    flips(die, row, offset, byte_lo, nbytes, data, pos);
    for (int i = 0; i < nbytes; i++) n += $countones(data[i]);
    foreach (pos[p]) n += data[pos[p]/8-byte_lo][pos[p]%8] ? -1 : 1;
    return n;
  endfunction

  // Marks a die failed (DF_UNCORR, DF_STUCK) or working again (DF_NONE).
  function void set_die_fail(int die, bnf_die_fail_e m);
    if (m == DF_NONE) begin
      if (die_fail.exists(die)) die_fail.delete(die);
    end else begin
      die_fail[die] = m;
    end
  endfunction

  function bnf_die_fail_e die_fail_of(int die);
    return die_fail.exists(die) ? die_fail[die] : DF_NONE;
  endfunction

  function void set_optimum(int die, int row, int opt);
    opt_page[(longint'(die)<<20)|row] = opt;
  endfunction

  function int optimum(int die, int row);
    longint k;
    k = (longint'(die) << 20) | row;
    return opt_page.exists(k) ? opt_page[k] : opt_default;
  endfunction

  // Page bit positions in bytes [byte_lo, byte_lo + nbytes) that a read at offset returns
  // inverted, in ascending order; data holds the stored bytes of that range (data[0] is page
  // byte byte_lo).
  function void flips(int die, int row, int offset, int byte_lo, int nbytes,
                      const ref byte unsigned data[], ref int pos[$]);
    pos.delete();
    // A failed die's reads are noise: one hash per 32 bits of the page, a bit inverted where
    // its hash bit is set.
    if (die_fail_of(die) == DF_UNCORR) begin
      for (int w = (8 * byte_lo) >> 5; (w << 5) < 8 * (byte_lo + nbytes); w++) begin
        int unsigned h;
        h = hash(die ^ 32'h6A09_E667, row ^ (offset << 24), 32'h2000_0000 | w);
        for (int k = 0; k < 32; k++) begin
          int n;
          n = (w << 5) + k;
          if (h[k] && n >= 8 * byte_lo && n < 8 * (byte_lo + nbytes)) pos.push_back(n);
        end
      end
      return;
    end
    case (mode)
      ERR_RELIAB: begin
        real v;
        real sg;
        real dr;
        v  = real'(offset - optimum(die, row)) * step;
        sg = sigma_of(die, row);
        dr = drift_of(die, row);
        for (int i = 0; i < nbytes; i++) begin
          for (int k = 0; k < 8; k++) begin
            int  n;
            bit  b;
            real vt;
            n  = 8 * (byte_lo + i) + k;
            b  = data[i][k];
            vt = (b ? -1.0 : 1.0) + sg * gauss(die, row, n) + dr;
            if ((vt < v) != b) pos.push_back(n);
          end
        end
      end
      ERR_FIXED: begin
        int nerr;
        int rbits;
        nerr  = fixed_n.exists(offset) ? fixed_n[offset] : 0;
        rbits = 8 * region_bytes;
        if (nerr > 0) begin
          for (int r = byte_lo / region_bytes; r * region_bytes < byte_lo + nbytes; r++) begin
            bit chosen[int];
            int got;
            int i;
            got = 0;
            i   = 0;
            while (got < nerr && got < rbits) begin
              int n;
              n = r * rbits + int'(hash(die, row, 32'h4000_0000 | (r << 20) | i) % rbits);
              i++;
              if (!chosen.exists(n)) begin
                chosen[n] = 1'b1;
                got++;
              end
            end
            foreach (chosen[n]) begin
              if (n >= 8 * byte_lo && n < 8 * (byte_lo + nbytes)) pos.push_back(n);
            end
          end
        end
      end
      default: ;
    endcase
  endfunction

endclass
