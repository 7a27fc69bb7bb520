// Basalt-NFC LDPC codec reference model (see bnf_codec_model.h and the LDPC codec page).
#include "bnf_codec_model.h"

#include <algorithm>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <tuple>

namespace bnf {

namespace {

// rot(v, s)[r] = v[(r + s) mod Z]: check r of a circulant with shift s sees bit (r + s) mod Z.
inline int rot_idx(int r, int s, int mask) { return (r + s) & mask; }

inline int sat_p(int v) {
  return v > kPosteriorMax ? kPosteriorMax : (v < -kPosteriorMax ? -kPosteriorMax : v);
}

bool fail(std::string* err, const std::string& msg) {
  if (err) *err = msg;
  return false;
}

// Parses the row-major list at row_base; returns false when it is not a valid list for code.
bool parse_rows(const std::vector<uint32_t>& w, int row_base, Code* c, std::string* err) {
  c->by_layer.assign(c->m_b, std::vector<RowEntry>());
  if (row_base + c->n_row > static_cast<int>(w.size())) return fail(err, "row list too long");
  int layer = 0;
  for (int q = 0; q < c->n_row; ++q) {
    uint32_t e = w[row_base + q];
    if (layer >= c->m_b) return fail(err, "row-major list has too many layers");
    RowEntry re;
    re.valid = ((e >> 30) & 1u) != 0;
    re.col = static_cast<int>((e >> 8) & 0x3FFu);
    re.shift = static_cast<int>(e & 0xFFu);
    if (re.valid && (re.col >= c->n_b || re.shift >= c->z))
      return fail(err, "row entry out of range");
    c->by_layer[layer].push_back(re);
    if (e >> 31) ++layer;
  }
  if (layer != c->m_b) return fail(err, "row-major list does not hold M_b layers");
  for (int i = 0; i < c->m_b; ++i) {
    std::vector<std::tuple<int, int>> a;
    std::vector<std::tuple<int, int>> b;
    for (const RowEntry& re : c->by_layer[i])
      if (re.valid) a.emplace_back(re.col, re.shift);
    for (int j = 0; j < c->n_b; ++j)
      for (const Circulant& ci : c->by_col[j])
        if (ci.row == i) b.emplace_back(ci.col, ci.shift);
    std::sort(a.begin(), a.end());
    if (a != b) return fail(err, "row-major and column-major lists differ");
    if (static_cast<int>(a.size()) > kRowWMax || a.size() < 2)
      return fail(err, "layer edge count out of range");
  }
  for (size_t q = static_cast<size_t>(row_base + c->n_row); q < w.size(); ++q)
    if (w[q] != 0) return fail(err, "words after the row-major list not zero");
  return true;
}

}  // namespace

int load_code_words(const std::vector<uint32_t>& w, Code* code, std::string* err) {
  Code c;
  if (w.size() < static_cast<size_t>(kColBase)) {
    fail(err, "image shorter than its header");
    return -2;
  }
  c.z_log2 = static_cast<int>(w[0] & 0xFu);
  c.m_b = static_cast<int>((w[0] >> 8) & 0xFFu);
  c.n_b = static_cast<int>((w[0] >> 16) & 0x3FFu);
  c.k_b = static_cast<int>(w[1] & 0x3FFu);
  c.n_col = static_cast<int>((w[1] >> 16) & 0xFFFu);
  c.n_row = static_cast<int>(w[2] & 0xFFFu);
  c.bch_t = static_cast<int>((w[2] >> 16) & 0xFu);
  c.z = 1 << c.z_log2;
  if (c.n_b == 0 || c.m_b < 4 || c.m_b > 63 || c.k_b != c.n_b - c.m_b || c.z_log2 > 8) {
    fail(err, "header fields inconsistent");
    return -3;
  }
  if (kColBase + c.n_col > static_cast<int>(w.size())) {
    fail(err, "column list longer than the image");
    return -3;
  }
  // Column-major list: all N_b columns by column, each column's rows ascending.
  c.by_col.assign(c.n_b, std::vector<Circulant>());
  int prev_col = -1;
  int prev_row = -1;
  for (int q = 0; q < c.n_col; ++q) {
    uint32_t e = w[kColBase + q];
    Circulant ci;
    ci.shift = static_cast<int>(e & 0xFFu);
    ci.row = static_cast<int>((e >> 8) & 0x3Fu);
    ci.col = static_cast<int>((e >> 14) & 0x3FFu);
    bool last = (e >> 31) != 0;
    bool in_order = ci.col > prev_col || (ci.col == prev_col && ci.row > prev_row);
    if (!in_order || ci.col >= c.n_b || ci.row >= c.m_b || ci.shift >= c.z) {
      fail(err, "column entry out of order or range");
      return -4;
    }
    int next_col = q + 1 < c.n_col ? static_cast<int>((w[kColBase + q + 1] >> 14) & 0x3FFu) : -1;
    if (last != (next_col != ci.col)) {
      fail(err, "column entry last flag wrong");
      return -4;
    }
    c.by_col[ci.col].push_back(ci);
    prev_col = ci.col;
    prev_row = ci.row;
  }
  for (int j = 0; j < c.n_b; ++j) {
    if (c.by_col[j].empty() || c.by_col[j].size() > 4) {
      fail(err, "a block column has no or more than 4 circulants");
      return -4;
    }
  }
  // The row-major list starts at ROW_BASE = 16 + CTAB_COL_MAX, CTAB_COL_MAX = 4 * BC_MAX, and
  // the image ends at ROW_BASE + CTAB_COL_MAX + 2 * BR_MAX. The image length fixes BC_MAX only
  // together with BR_MAX, so ROW_BASE is the candidate whose list parses: the words between the
  // lists are zero and a list never starts with a zero word.
  std::string why = "no row-major list found";
  bool found = false;
  for (int bc = c.n_b; !found && kColBase + 8 * bc + 2 * c.m_b <= static_cast<int>(w.size());
       ++bc) {
    int row_base = kColBase + 4 * bc;
    int br2 = static_cast<int>(w.size()) - kColBase - 8 * bc;
    if (br2 % 2 != 0 || br2 / 2 < c.m_b || br2 / 2 > 63) continue;
    if (w[row_base] == 0) continue;
    bool gap_zero = true;
    for (int q = kColBase + c.n_col; q < row_base; ++q) gap_zero = gap_zero && w[q] == 0;
    if (!gap_zero) continue;
    found = parse_rows(w, row_base, &c, &why);
  }
  if (!found) {
    fail(err, why);
    return -5;
  }
  c.loaded = true;
  *code = c;
  return 0;
}

int load_code_file(const std::string& path, Code* code, std::string* err) {
  std::ifstream f(path);
  if (!f) {
    fail(err, "cannot open " + path);
    return -1;
  }
  std::vector<uint32_t> w;
  std::string line;
  while (std::getline(f, line)) {
    size_t a = line.find_first_not_of(" \t\r");
    if (a == std::string::npos) continue;
    if (line.compare(a, 2, "//") == 0) continue;
    char* end = nullptr;
    unsigned long v = std::strtoul(line.c_str() + a, &end, 16);
    if (end == line.c_str() + a) {
      fail(err, "bad line in " + path);
      return -1;
    }
    w.push_back(static_cast<uint32_t>(v));
  }
  return load_code_words(w, code, err);
}

void encode(const Code& c, const uint8_t* info, uint8_t* cw) {
  const int z = c.z;
  const int mask = z - 1;
  std::vector<uint8_t> u(info, info + c.k_bits());
  std::vector<uint8_t> lam(static_cast<size_t>(c.m_b) * z, 0);
  for (int j = 0; j < c.k_b; ++j) {
    for (const Circulant& ci : c.by_col[j]) {
      uint8_t* l = &lam[static_cast<size_t>(ci.row) * z];
      const uint8_t* v = &u[static_cast<size_t>(j) * z];
      for (int r = 0; r < z; ++r) l[r] ^= v[rot_idx(r, ci.shift, mask)];
    }
  }
  const int r_mid = c.m_b / 2;
  std::vector<uint8_t> p(static_cast<size_t>(c.m_b) * z, 0);
  for (int i = 0; i < c.m_b; ++i)
    for (int r = 0; r < z; ++r) p[r] ^= lam[static_cast<size_t>(i) * z + r];
  for (int r = 0; r < z; ++r) p[z + r] = lam[r] ^ p[rot_idx(r, 1, mask)];
  for (int t = 1; t <= c.m_b - 2; ++t) {
    for (int r = 0; r < z; ++r) {
      uint8_t v = lam[static_cast<size_t>(t) * z + r] ^ p[static_cast<size_t>(t) * z + r];
      if (t == r_mid) v ^= p[r];
      p[static_cast<size_t>(t + 1) * z + r] = v;
    }
  }
  std::copy(u.begin(), u.end(), cw);
  std::copy(p.begin(), p.end(), cw + c.k_bits());
}

namespace {

// Syndrome of block rows, one byte per check.
std::vector<uint8_t> syndrome(const Code& c, const uint8_t* cw) {
  const int z = c.z;
  const int mask = z - 1;
  std::vector<uint8_t> s(static_cast<size_t>(c.m_b) * z, 0);
  for (int j = 0; j < c.n_b; ++j) {
    const uint8_t* v = cw + static_cast<size_t>(j) * z;
    for (const Circulant& ci : c.by_col[j]) {
      uint8_t* sr = &s[static_cast<size_t>(ci.row) * z];
      for (int r = 0; r < z; ++r) sr[r] ^= v[rot_idx(r, ci.shift, mask)];
    }
  }
  return s;
}

}  // namespace

bool check(const Code& c, const uint8_t* cw) {
  std::vector<uint8_t> s = syndrome(c, cw);
  return std::all_of(s.begin(), s.end(), [](uint8_t b) { return b == 0; });
}

BfResult bf_decode(const Code& c, const CodecCfg& cfg, const uint8_t* in, uint8_t* out) {
  const int z = c.z;
  const int mask = z - 1;
  std::vector<uint8_t> bits(in, in + c.n_bits());
  std::vector<uint8_t> s = syndrome(c, bits.data());
  BfResult res{false, 0, 0};
  auto weight = [&]() {
    int w = 0;
    for (uint8_t b : s) w += b;
    return w;
  };
  // Flip vectors of the last BF_LAG columns, not yet applied to the syndrome.
  std::vector<std::vector<uint8_t>> pending(c.n_b, std::vector<uint8_t>(z, 0));
  auto apply = [&](int j) {
    const std::vector<uint8_t>& f = pending[j];
    for (const Circulant& ci : c.by_col[j]) {
      uint8_t* sr = &s[static_cast<size_t>(ci.row) * z];
      for (int r = 0; r < z; ++r) sr[r] ^= f[rot_idx(r, ci.shift, mask)];
    }
  };
  int w = weight();
  std::vector<int> u(z);
  long flips = 0;
  while (w != 0) {
    if (res.iter >= cfg.bf_max_iter) break;
    ++res.iter;
    int t = cfg.bf_thr_t[3];
    if (w >= cfg.bf_thr_w[0]) {
      t = cfg.bf_thr_t[0];
    } else if (w >= cfg.bf_thr_w[1]) {
      t = cfg.bf_thr_t[1];
    } else if (w >= cfg.bf_thr_w[2]) {
      t = cfg.bf_thr_t[2];
    }
    for (int j = 0; j < c.n_b; ++j) {
      // S' of column j holds the updates of columns 0 .. j - BF_LAG - 1.
      if (j - kBfLag - 1 >= 0) apply(j - kBfLag - 1);
      std::fill(u.begin(), u.end(), 0);
      for (const Circulant& ci : c.by_col[j]) {
        const uint8_t* sr = &s[static_cast<size_t>(ci.row) * z];
        // Bit k sits in check (k - s) mod Z of this circulant.
        for (int k = 0; k < z; ++k) u[k] += sr[(k - ci.shift) & mask];
      }
      const int d = static_cast<int>(c.by_col[j].size());
      const int thr = std::min(t, d);
      std::vector<uint8_t>& f = pending[j];
      uint8_t* cj = &bits[static_cast<size_t>(j) * z];
      for (int k = 0; k < z; ++k) {
        f[k] = u[k] >= thr ? 1 : 0;
        cj[k] ^= f[k];
        flips += f[k];
      }
    }
    for (int j = std::max(0, c.n_b - kBfLag - 1); j < c.n_b; ++j) apply(j);
    w = weight();
  }
  res.ok = (w == 0);
  res.flips = static_cast<int>(std::min<long>(flips, kFlipsMax));
  std::copy(bits.begin(), bits.end(), out);
  return res;
}

namespace {

// Compact check messages of one layer and its valid edges in list order (edge index e).
struct MsLayer {
  std::vector<int> col;
  std::vector<int> shift;
  std::vector<int16_t> min1;
  std::vector<int16_t> min2;
  std::vector<int16_t> idx;
  std::vector<int16_t> rs;  // rs[e * Z + r]
};

struct MsScratch {
  std::vector<int16_t> q;     // Q_e, [e * Z + r]
  std::vector<int16_t> hard;  // hard decision of P_e as read, [e * Z + r]
  std::vector<int16_t> pe;
  std::vector<int16_t> par;
  std::vector<int16_t> sqp;
  std::vector<int16_t> chg;
};

// rot(v, s) of one block column into dst, as two contiguous copies.
inline void read_rot(const int16_t* src, int s, int z, int16_t* dst) {
  std::copy(src + s, src + z, dst);
  std::copy(src, src + s, dst + (z - s));
}

inline void write_rot(const int16_t* src, int s, int z, int16_t* dst) {
  std::copy(src, src + (z - s), dst + s);
  std::copy(src + (z - s), src + z, dst);
}

#define BNF_RESTRICT __restrict

// Branch-free helpers on 16-bit values (so that the loops over r vectorize).
inline int16_t sel16(bool c, int16_t a, int16_t b) {
  int16_t m = static_cast<int16_t>(-static_cast<int16_t>(c));
  return static_cast<int16_t>(b ^ ((a ^ b) & m));
}

inline int16_t sat16(int v) {
  return static_cast<int16_t>(std::max(-kPosteriorMax, std::min(kPosteriorMax, v)));
}

// R_e = (rs ? -1 : +1) * max(mag - offset, 0).
inline int16_t r_msg(int16_t mag, int off, int16_t rs) {
  int m = std::max(mag - off, 0);
  int neg = -static_cast<int>(rs);
  return static_cast<int16_t>((m ^ neg) - neg);
}

// Read of edge e: Q_e = sat(P_e - R_e_old), hard decisions as read, check and sign parities.
template <int ZT>
void ms_read(int zrt, int off, int16_t e, const int16_t* BNF_RESTRICT pe,
             const int16_t* BNF_RESTRICT min1, const int16_t* BNF_RESTRICT min2,
             const int16_t* BNF_RESTRICT idx, const int16_t* BNF_RESTRICT rs,
             int16_t* BNF_RESTRICT q, int16_t* BNF_RESTRICT hard, int16_t* BNF_RESTRICT par,
             int16_t* BNF_RESTRICT sqp) {
  const int z = ZT ? ZT : zrt;
  for (int r = 0; r < z; ++r) {
    int16_t mag = sel16(idx[r] == e, min2[r], min1[r]);
    int16_t qv = sat16(pe[r] - r_msg(mag, off, rs[r]));
    int16_t h = static_cast<int16_t>(pe[r] < 0);
    q[r] = qv;
    hard[r] = h;
    par[r] = static_cast<int16_t>(par[r] ^ h);
    sqp[r] = static_cast<int16_t>(sqp[r] ^ static_cast<int16_t>(qv < 0));
  }
}

// Compare-select of edge e into min1, min2, idx (strict compare: smallest e wins a tie) and
// the edge's new sign bit rs_e = sq_e XOR (XOR of all sq).
template <int ZT>
void ms_select(int zrt, int16_t e, const int16_t* BNF_RESTRICT q,
               const int16_t* BNF_RESTRICT sqp, int16_t* BNF_RESTRICT n1,
               int16_t* BNF_RESTRICT n2, int16_t* BNF_RESTRICT ni, int16_t* BNF_RESTRICT rs) {
  const int z = ZT ? ZT : zrt;
  for (int r = 0; r < z; ++r) {
    int16_t a = static_cast<int16_t>(std::min<int>(std::abs(static_cast<int>(q[r])), kMagMax));
    bool lt1 = a < n1[r];
    int16_t m2 = std::min(a, n2[r]);
    n2[r] = sel16(lt1, n1[r], m2);
    n1[r] = sel16(lt1, a, n1[r]);
    ni[r] = sel16(lt1, e, ni[r]);
    rs[r] = static_cast<int16_t>(static_cast<int16_t>(q[r] < 0) ^ sqp[r]);
  }
}

// Write of edge e: P = sat(Q_e + R_e_new) into pe, and whether a hard decision changed.
template <int ZT>
void ms_write(int zrt, int off, int16_t e, const int16_t* BNF_RESTRICT q,
              const int16_t* BNF_RESTRICT hard, const int16_t* BNF_RESTRICT n1,
              const int16_t* BNF_RESTRICT n2, const int16_t* BNF_RESTRICT ni,
              const int16_t* BNF_RESTRICT rs, int16_t* BNF_RESTRICT pe,
              int16_t* BNF_RESTRICT chg) {
  const int z = ZT ? ZT : zrt;
  for (int r = 0; r < z; ++r) {
    int16_t mag = sel16(ni[r] == e, n2[r], n1[r]);
    int16_t pv = sat16(q[r] + r_msg(mag, off, rs[r]));
    pe[r] = pv;
    chg[r] = static_cast<int16_t>(chg[r] | (static_cast<int16_t>(pv < 0) ^ hard[r]));
  }
}

// One layer of the offset min-sum rule; ZT is Z when known at compile time, else 0.
template <int ZT>
void ms_layer(int zrt, int off, int16_t* p, MsLayer* l, MsScratch* w, bool* checks_ok) {
  const int z = ZT ? ZT : zrt;
  const int d = static_cast<int>(l->col.size());
  int16_t* par = w->par.data();
  int16_t* sqp = w->sqp.data();
  int16_t* chg = w->chg.data();
  int16_t* pe = w->pe.data();
  std::fill(par, par + z, 0);
  std::fill(sqp, sqp + z, 0);
  std::fill(chg, chg + z, 0);
  for (int e = 0; e < d; ++e) {
    const size_t o = static_cast<size_t>(e) * z;
    read_rot(p + static_cast<size_t>(l->col[e]) * z, l->shift[e], z, pe);
    ms_read<ZT>(z, off, static_cast<int16_t>(e), pe, l->min1.data(), l->min2.data(),
                l->idx.data(), &l->rs[o], &w->q[o], &w->hard[o], par, sqp);
  }
  int16_t* n1 = l->min1.data();
  int16_t* n2 = l->min2.data();
  int16_t* ni = l->idx.data();
  std::fill(n1, n1 + z, static_cast<int16_t>(kMagMax));
  std::fill(n2, n2 + z, static_cast<int16_t>(kMagMax));
  std::fill(ni, ni + z, 0);
  for (int e = 0; e < d; ++e) {
    const size_t o = static_cast<size_t>(e) * z;
    ms_select<ZT>(z, static_cast<int16_t>(e), &w->q[o], sqp, n1, n2, ni, &l->rs[o]);
  }
  // A written hard decision that differs from the one read blocks early termination.
  for (int e = 0; e < d; ++e) {
    const size_t o = static_cast<size_t>(e) * z;
    ms_write<ZT>(z, off, static_cast<int16_t>(e), &w->q[o], &w->hard[o], n1, n2, ni,
                 &l->rs[o], pe, chg);
    write_rot(pe, l->shift[e], z, p + static_cast<size_t>(l->col[e]) * z);
  }
  int16_t any = 0;
  for (int r = 0; r < z; ++r) any = static_cast<int16_t>(any | par[r] | chg[r]);
  if (any) *checks_ok = false;
}

}  // namespace

MsResult ms_decode(const Code& c, const CodecCfg& cfg, bool soft, const uint8_t* llr,
                   uint8_t* out) {
  const int z = c.z;
  std::vector<int16_t> p(static_cast<size_t>(c.n_bits()));
  for (int n = 0; n < c.n_bits(); ++n) {
    int sign = (llr[n] >> 2) & 1;
    int mag = soft ? cfg.ms_soft_mag[llr[n] & 3] : cfg.ms_hard_mag;
    p[n] = static_cast<int16_t>(sign ? -mag : mag);
  }
  std::vector<MsLayer> layers(c.m_b);
  for (int i = 0; i < c.m_b; ++i) {
    MsLayer& l = layers[i];
    for (const RowEntry& re : c.by_layer[i]) {
      if (!re.valid) continue;
      l.col.push_back(re.col);
      l.shift.push_back(re.shift);
    }
    // All R_e start at 0: min1 = min2 = 0 decode to 0 whatever the offset and signs.
    l.min1.assign(z, 0);
    l.min2.assign(z, 0);
    l.idx.assign(z, 0);
    l.rs.assign(l.col.size() * z, 0);
  }
  MsScratch w;
  w.q.assign(static_cast<size_t>(kRowWMax) * z, 0);
  w.hard.assign(static_cast<size_t>(kRowWMax) * z, 0);
  w.pe.assign(z, 0);
  w.par.assign(z, 0);
  w.sqp.assign(z, 0);
  w.chg.assign(z, 0);
  MsResult res{false, 0};
  for (int it = 1; it <= cfg.ms_max_iter; ++it) {
    res.iter = it;
    // Success needs, in every layer, the hard decisions as read to satisfy all checks and no
    // written posterior to change its hard decision.
    bool ok = true;
    for (int i = 0; i < c.m_b; ++i) {
      if (z == 128) {
        ms_layer<128>(z, cfg.ms_offset, p.data(), &layers[i], &w, &ok);
      } else if (z == 32) {
        ms_layer<32>(z, cfg.ms_offset, p.data(), &layers[i], &w, &ok);
      } else {
        ms_layer<0>(z, cfg.ms_offset, p.data(), &layers[i], &w, &ok);
      }
    }
    if (ok) {
      res.ok = true;
      break;
    }
  }
  for (int n = 0; n < c.n_bits(); ++n) out[n] = p[n] < 0 ? 1 : 0;
  return res;
}

void hard_llr(size_t n, const uint8_t* bits, uint8_t* llr) {
  for (size_t k = 0; k < n; ++k) llr[k] = static_cast<uint8_t>((bits[k] & 1) << 2);
}

void combine(const CodecCfg& cfg, size_t n, const uint8_t* b0, const uint8_t* b1,
             const uint8_t* b2, uint8_t* llr) {
  for (size_t k = 0; k < n; ++k) {
    int t = (b2[k] & 1) << 2 | (b1[k] & 1) << 1 | (b0[k] & 1);
    llr[k] = static_cast<uint8_t>(cfg.soft_llr[t] & 7);
  }
}

uint32_t crc32(const uint8_t* data, size_t n) {
  static uint32_t table[256];
  static bool ready = false;
  if (!ready) {
    for (uint32_t b = 0; b < 256; ++b) {
      uint32_t v = b;
      for (int k = 0; k < 8; ++k) v = (v & 1u) ? (v >> 1) ^ 0xEDB88320u : v >> 1;
      table[b] = v;
    }
    ready = true;
  }
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t k = 0; k < n; ++k) crc = (crc >> 8) ^ table[(crc ^ data[k]) & 0xFFu];
  return crc ^ 0xFFFFFFFFu;
}

Prbs23::Prbs23(uint32_t seed) : state_(seed & 0x7FFFFFu) {
  if (state_ == 0) state_ = 1;
}

int Prbs23::next() {
  int o = static_cast<int>((state_ >> 22) & 1u);
  uint32_t fb = ((state_ >> 22) ^ (state_ >> 17)) & 1u;
  state_ = ((state_ << 1) | fb) & 0x7FFFFFu;
  return o;
}

void randomize(uint8_t* bits, size_t nbits, uint32_t seed) {
  Prbs23 g(seed);
  for (size_t k = 0; k < nbits; ++k) bits[k] ^= static_cast<uint8_t>(g.next());
}

uint64_t SplitMix64::next() {
  state_ += 0x9E3779B97F4A7C15ull;
  uint64_t v = state_;
  v = (v ^ (v >> 30)) * 0xBF58476D1CE4E5B9ull;
  v = (v ^ (v >> 27)) * 0x94D049BB133111EBull;
  return v ^ (v >> 31);
}

uint64_t SplitMix64::below(uint64_t n) { return n ? next() % n : 0; }

double SplitMix64::uniform() {
  return static_cast<double>(next() >> 11) * (1.0 / 9007199254740992.0);  // 53 bits / 2^53
}

void rand_errors(uint8_t* bits, size_t nbits, int nerr, uint64_t seed) {
  if (nerr <= 0 || nbits == 0) return;
  size_t want = std::min(static_cast<size_t>(nerr), nbits);
  SplitMix64 g(seed);
  std::vector<uint8_t> hit(nbits, 0);
  size_t got = 0;
  while (got < want) {
    size_t k = static_cast<size_t>(g.below(nbits));
    if (hit[k]) continue;
    hit[k] = 1;
    bits[k] ^= 1;
    ++got;
  }
}

}  // namespace bnf
