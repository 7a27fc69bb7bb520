// Decoding statistics of the resident codes (the LDPC codec page, "Decoding performance").
//
// For every resident code of both configurations: 2,000 codewords from a fixed seed (random
// information bits, encoded and checked with H*c = 0), each decoded by the reference model at
// the default settings:
//   bit-flip   with a fixed number of random bit errors,
//   hard min-sum with a fixed number of random bit errors,
//   soft min-sum on the three-read channel below with a fixed number of centre-read errors,
//   and hard min-sum on the centre read of that same channel (soft must correct more).
// A codeword counts as corrected when the decoder reports success and its output equals the
// transmitted codeword. Prints one line per code and decoder with the misses; exits non-zero
// when a rate is below 99% or soft decoding does not beat hard decoding on its channel.
//
// Soft channel: bit b has threshold voltage V = (1 - 2b) + sigma * g, g standard normal;
// a read at reference v returns 1 when V < v. Read 0 (slot 0, b0) is at 0, read 1 (b1) at
// -DELTA, read 2 (b2) at +DELTA. Exactly E bits have their centre read wrong: E distinct bits
// are chosen uniformly and draw g from the normal tail beyond the centre, every other bit from
// the rest of the normal law, with sigma = 1 / Q^-1(E / N) (E errors expected in N bits);
// only the read region of V is drawn (see soft_reads). The hard reference runs on the first
// 200 codewords of each code.
//
// The BCH-enabled code of each configuration (the Outer BCH code page, "Code-table field") runs
// the same three decoders at error counts scaled to its 1,664 parity bits as the Decoding
// performance section scales the resident codes (bit-flip with the square of the proportion,
// min-sum in proportion to 1,792), its information bits 0 .. 16,639 random and the BCH parity
// and padding from the outer BCH model. Each decode is then followed by the recovery step of
// that page: the BCH decode of the output's bits 0 .. K + 15 t - 1 after a success with nonzero
// syndromes or a min-sum stop at the iteration limit (not after a bit-flip stop). Its line
// "+ BCH" counts a codeword as corrected when those bits equal the transmitted ones; it must
// reach 99% as well, and the misses that the BCH step rescued are listed.
//
// Usage: codec_stats [--cases DIR] [--n COUNT] [--only CFG:CODE] [--set KEY=VALUE]...
//                    [--bf E] [--ms E] [--soft E] [--delta D] [--no-hard-ref]
// (the overrides are for tuning; the test runs without options).
#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "bnf_codec_model.h"

extern "C" {
int bnf_m_load_code(int code, const char* path);
int bnf_m_code_field(int code, int field);
void bnf_m_ws_clear(int ws);
void bnf_m_ws_set(int ws, int idx, unsigned int w);
unsigned int bnf_m_ws_get(int ws, int idx);
void bnf_m_set_cfg(int key, int value);
void bnf_m_encode(int code, int ws_info, int ws_cw);
int bnf_m_check(int code, int ws_cw);
int bnf_m_bf_decode(int code, int ws_in, int ws_out, int* iter, int* flips);
void bnf_m_hard_llr(int code, int ws, int lw);
void bnf_m_combine(int code, int ws0, int ws1, int ws2, int lw);
int bnf_m_ms_decode(int code, int is_soft, int lw, int ws_out, int* iter);
void bnf_m_rand_errors(int ws, int nbits, int nerr, int seed);
int bnf_m_bch_config(int w, int t_max);
void bnf_m_bch_encode(int ws, int t);
int bnf_m_bch_decode(int ws, int t);
}

namespace {

constexpr int kCodewords = 2000;
constexpr int kHardRefCodewords = 200;  // hard min-sum on the soft channel: first codewords
constexpr double kMinRate = 0.99;
constexpr uint64_t kSeed = 0x5354415453ull;  // statistics seed
constexpr double kPi = 3.14159265358979323846;
constexpr double kDelta = 0.3;               // soft read reference offset
// Workspaces used here.
constexpr int kWsInfo = 0;
constexpr int kWsCw = 1;
constexpr int kWsRx = 2;
constexpr int kWsOut = 3;
constexpr int kWsRd0 = 4;
constexpr int kWsRd1 = 5;
constexpr int kWsRd2 = 6;
constexpr int kLw = 0;

// Error counts per code (the LDPC codec page, "Decoding performance"): bit-flip, hard min-sum, and
// centre-read errors of the soft channel.
// A BCH-enabled code has bch_t > 0, its image codes_<cfg>_bch.hex and its W and T_MAX.
struct CodeJob {
  const char* cfg;
  int index;
  int e_bf;
  int e_ms;
  int e_soft;
  int bch_t;
  int w;
};

constexpr int kBchIndex = 4;        // stream index of the BCH-enabled code
constexpr int kBchKBits = 16640;    // bits covered by the outer BCH code
constexpr int kBchM = 15;           // parity bits per unit of strength

const CodeJob kJobs[] = {
    {"enterprise", 0, 20, 60, 200, 0, 128},  {"enterprise", 1, 15, 51, 171, 0, 128},
    {"enterprise", 2, 10, 43, 143, 0, 128},  {"enterprise", 3, 5, 30, 114, 0, 128},
    {"boot", 0, 20, 60, 200, 0, 64},         {"boot", 1, 15, 51, 171, 0, 64},
    {"enterprise", kBchIndex, 17, 56, 186, 8, 128}, {"boot", kBchIndex, 17, 56, 186, 4, 64},
};

struct Tally {
  int ok = 0;
  long iter_sum = 0;
  int iter_max = 0;
  std::vector<int> misses;
  std::vector<int> miscorrections;
};

uint64_t mix(uint64_t a, uint64_t b) {
  bnf::SplitMix64 g(a * 0x9E3779B97F4A7C15ull ^ b);
  return g.next();
}

std::vector<uint32_t> ws_read(int ws, int nbits) {
  std::vector<uint32_t> w((nbits + 31) / 32);
  for (size_t k = 0; k < w.size(); ++k) w[k] = bnf_m_ws_get(ws, static_cast<int>(k));
  return w;
}

void ws_write(int ws, const std::vector<uint32_t>& w) {
  for (size_t k = 0; k < w.size(); ++k) bnf_m_ws_set(ws, static_cast<int>(k), w[k]);
}

bool same_bits(const std::vector<uint32_t>& a, const std::vector<uint32_t>& b, int nbits) {
  for (int n = 0; n < nbits; ++n)
    if (((a[n >> 5] ^ b[n >> 5]) >> (n & 31)) & 1u) return false;
  return true;
}

// Inverse of the standard normal CDF (rational approximation, refined by Newton steps).
double norm_cdf(double x) { return 0.5 * std::erfc(-x / std::sqrt(2.0)); }

double norm_inv(double p) {
  static const double a[] = {-3.969683028665376e+01, 2.209460984245205e+02,
                             -2.759285104469687e+02, 1.383577518672690e+02,
                             -3.066479806614716e+01, 2.506628277459239e+00};
  static const double b[] = {-5.447609879822406e+01, 1.615858368580409e+02,
                             -1.556989798598866e+02, 6.680131188771972e+01,
                             -1.328068155288572e+01};
  static const double c[] = {-7.784894002430293e-03, -3.223964580411365e-01,
                             -2.400758277161838e+00, -2.549732539343734e+00,
                             4.374664141464968e+00,  2.938163982698783e+00};
  static const double d[] = {7.784695709041462e-03, 3.224671290700398e-01,
                             2.445134137142996e+00, 3.754408661907416e+00};
  double x;
  if (p < 0.02425) {
    double q = std::sqrt(-2 * std::log(p));
    x = (((((c[0] * q + c[1]) * q + c[2]) * q + c[3]) * q + c[4]) * q + c[5]) /
        ((((d[0] * q + d[1]) * q + d[2]) * q + d[3]) * q + 1);
  } else if (p > 1 - 0.02425) {
    double q = std::sqrt(-2 * std::log(1 - p));
    x = -(((((c[0] * q + c[1]) * q + c[2]) * q + c[3]) * q + c[4]) * q + c[5]) /
        ((((d[0] * q + d[1]) * q + d[2]) * q + d[3]) * q + 1);
  } else {
    double q = p - 0.5;
    double r = q * q;
    x = (((((a[0] * r + a[1]) * r + a[2]) * r + a[3]) * r + a[4]) * r + a[5]) * q /
        (((((b[0] * r + b[1]) * r + b[2]) * r + b[3]) * r + b[4]) * r + 1);
  }
  for (int k = 0; k < 2; ++k) {
    double e = norm_cdf(x) - p;
    x -= e * std::sqrt(2 * kPi) * std::exp(x * x / 2);
  }
  return x;
}

// Three reads of a codeword through the soft channel with exactly nerr centre-read errors.
// Only the read region of V matters, so each bit draws its region: with t = 1 / sigma and the
// voltage in the frame of the stored state (1 + sigma g), a correct bit lies in [0, DELTA)
// with probability (Phi((DELTA - 1) t) - Phi(-t)) / (1 - Phi(-t)), else at or above DELTA; a
// wrong bit lies in [-DELTA, 0) with probability (Phi(-t) - Phi((-DELTA - 1) t)) / Phi(-t),
// else below -DELTA.
void soft_reads(const std::vector<uint32_t>& cw, int nbits, int nerr, double delta,
                uint64_t seed, std::vector<uint32_t>* rd0, std::vector<uint32_t>* rd1,
                std::vector<uint32_t>* rd2) {
  bnf::SplitMix64 g(seed);
  std::vector<uint8_t> wrong(nbits, 0);
  for (int got = 0; got < nerr;) {
    int k = static_cast<int>(g.below(nbits));
    if (!wrong[k]) {
      wrong[k] = 1;
      ++got;
    }
  }
  const double t = norm_inv(1.0 - static_cast<double>(nerr) / nbits);
  const double p_err = norm_cdf(-t);
  const double p_weak_ok = (norm_cdf((delta - 1.0) * t) - p_err) / (1.0 - p_err);
  const double p_weak_err = (p_err - norm_cdf((-delta - 1.0) * t)) / p_err;
  rd0->assign(cw.size(), 0);
  rd1->assign(cw.size(), 0);
  rd2->assign(cw.size(), 0);
  for (int n = 0; n < nbits; ++n) {
    const int bit = (cw[n >> 5] >> (n & 31)) & 1;
    const bool weak = g.uniform() < (wrong[n] ? p_weak_err : p_weak_ok);
    // Voltage region in the frame of state 0: 0 at or above DELTA, 1 in [0, DELTA),
    // 2 in [-DELTA, 0), 3 below -DELTA.
    const int region = wrong[n] ? (weak ? 2 : 3) : (weak ? 1 : 0);
    // Reads of state 0 (V = V0): b0 = V0 < 0, b1 = V0 < -DELTA, b2 = V0 < DELTA; state 1 is
    // the mirror image (V = -V0).
    int b0 = region >= 2;
    int b1 = region == 3;
    int b2 = region >= 1;
    if (bit) {
      b0 = region <= 1;
      b1 = region == 0;
      b2 = region <= 2;
    }
    const uint32_t m = 1u << (n & 31);
    if (b0) (*rd0)[n >> 5] |= m;
    if (b1) (*rd1)[n >> 5] |= m;
    if (b2) (*rd2)[n >> 5] |= m;
  }
}

void print_line(const char* cfg, int idx, double rate, const char* what, int nerr,
                const Tally& t, int n, bool checked) {
  std::printf("%-10s code %d rate %.3f  %-22s %3d errors: %4d/%d (%6.2f%%), iterations mean %.2f"
              " max %d%s",
              cfg, idx, rate, what, nerr, t.ok, n, 100.0 * t.ok / n,
              t.ok ? static_cast<double>(t.iter_sum) / t.ok : 0.0, t.iter_max,
              checked ? "" : " (reference)");
  if (checked) {
    std::printf(", misses:");
    if (t.misses.empty()) std::printf(" none");
    size_t shown = 0;
    for (int m : t.misses) {
      if (shown++ == 20) {
        std::printf(" ... (%zu in all)", t.misses.size());
        break;
      }
      std::printf(" cw %d (%d errors)", m, nerr);
    }
    for (int m : t.miscorrections) std::printf(" [cw %d miscorrected]", m);
  }
  std::printf("\n");
  std::fflush(stdout);
}

}  // namespace

int main(int argc, char** argv) {
  std::string cases = "dv/tests/cases";
  int n_cw = kCodewords;
  std::string only;
  int bf_set = -1;
  int ms_set = -1;
  int soft_set = -1;
  double delta = kDelta;
  bool hard_ref = true;
  for (int a = 1; a < argc; ++a) {
    std::string s = argv[a];
    auto val = [&]() -> std::string {
      if (a + 1 >= argc) {
        std::fprintf(stderr, "codec_stats: %s needs a value\n", s.c_str());
        std::exit(2);
      }
      return argv[++a];
    };
    if (s == "--cases") {
      cases = val();
    } else if (s == "--n") {
      n_cw = std::atoi(val().c_str());
    } else if (s == "--only") {
      only = val();
    } else if (s == "--set") {
      std::string kv = val();
      size_t eq = kv.find('=');
      if (eq == std::string::npos) return 2;
      bnf_m_set_cfg(std::atoi(kv.substr(0, eq).c_str()), std::atoi(kv.substr(eq + 1).c_str()));
    } else if (s == "--bf") {
      bf_set = std::atoi(val().c_str());
    } else if (s == "--ms") {
      ms_set = std::atoi(val().c_str());
    } else if (s == "--soft") {
      soft_set = std::atoi(val().c_str());
    } else if (s == "--delta") {
      delta = std::atof(val().c_str());
    } else if (s == "--no-hard-ref") {
      hard_ref = false;
    } else {
      std::fprintf(stderr, "codec_stats: unknown option %s\n", s.c_str());
      return 2;
    }
  }
  auto t0 = std::chrono::steady_clock::now();
  std::string why;
  for (const CodeJob& job : kJobs) {
    char name[64];
    const bool is_bch = job.bch_t > 0;
    if (is_bch)
      std::snprintf(name, sizeof name, "%s:bch", job.cfg);
    else
      std::snprintf(name, sizeof name, "%s:%d", job.cfg, job.index);
    if (!only.empty() && only != name && only != job.cfg) continue;
    std::string path = cases + "/codes_" + job.cfg + "_" +
                       (is_bch ? std::string("bch") : std::to_string(job.index)) + ".hex";
    if (is_bch && bnf_m_bch_config(job.w, job.bch_t) != 0) {
      std::printf("TEST FAILED: codec_stats: outer BCH model refuses W %d T_MAX %d\n", job.w,
                  job.bch_t);
      return 1;
    }
    const int code = 0;
    if (bnf_m_load_code(code, path.c_str()) != 0) {
      std::printf("TEST FAILED: codec_stats: cannot load %s\n", path.c_str());
      return 1;
    }
    const int z = 1 << bnf_m_code_field(code, 0);
    const int n_b = bnf_m_code_field(code, 2);
    const int k_b = bnf_m_code_field(code, 3);
    const int nbits = n_b * z;
    const int kbits = k_b * z;
    const double rate = static_cast<double>(k_b) / n_b;
    const int e_bf = bf_set >= 0 ? bf_set : job.e_bf;
    const int e_ms = ms_set >= 0 ? ms_set : job.e_ms;
    const int e_soft = soft_set >= 0 ? soft_set : job.e_soft;
    if (is_bch && bnf_m_code_field(code, 6) != job.bch_t) {
      std::printf("TEST FAILED: codec_stats: %s carries bch_t %d, expected %d\n", path.c_str(),
                  bnf_m_code_field(code, 6), job.bch_t);
      return 1;
    }
    // Bits that the outer BCH step corrects and the host receives.
    const int bch_bits = kBchKBits + kBchM * job.bch_t;
    Tally bf;
    Tally ms;
    Tally sm;
    Tally hr;
    Tally bch_tl[3];
    std::vector<int> rescued[3];
    for (int i = 0; i < n_cw; ++i) {
      uint64_t s_cw = mix(mix(kSeed, static_cast<uint64_t>(&job - kJobs)), i);
      bnf::SplitMix64 g(s_cw);
      bnf_m_ws_clear(kWsInfo);
      std::vector<uint32_t> info((kbits + 31) / 32);
      for (auto& w : info) w = static_cast<uint32_t>(g.next());
      if (is_bch) {
        // covered bits random, BCH parity after them, the rest of the 2,096 bytes zero
        for (size_t k = kBchKBits / 32; k < info.size(); ++k) info[k] = 0;
      }
      ws_write(kWsInfo, info);
      if (is_bch) bnf_m_bch_encode(kWsInfo, job.bch_t);
      bnf_m_encode(code, kWsInfo, kWsCw);
      if (!bnf_m_check(code, kWsCw)) {
        std::printf("TEST FAILED: codec_stats: %s cw %d: encoded codeword fails H*c = 0\n",
                    name, i);
        return 1;
      }
      std::vector<uint32_t> cw = ws_read(kWsCw, nbits);
      int iter = 0;
      int flips = 0;
      // dec: 0 bit-flip, 1 hard min-sum, 2 soft min-sum, -1 the reference (no BCH step).
      auto tally = [&](Tally* t, int ok, int idx, int dec) {
        std::vector<uint32_t> out = ws_read(kWsOut, nbits);
        bool same = same_bits(out, cw, nbits);
        if (ok && same) {
          ++t->ok;
          t->iter_sum += iter;
          t->iter_max = std::max(t->iter_max, iter);
        } else {
          t->misses.push_back(idx);
          if (ok) t->miscorrections.push_back(idx);
        }
        if (!is_bch || dec < 0) return;
        // The recovery step: the BCH decode after a success, or after a min-sum stop at its
        // limit; a bit-flip stop goes on to hard min-sum without it.
        int st = 0;
        if (ok || dec > 0) st = bnf_m_bch_decode(kWsOut, job.bch_t);
        std::vector<uint32_t> fixed = ws_read(kWsOut, nbits);
        bool good = (ok || dec > 0) && st != 2 && same_bits(fixed, cw, bch_bits);
        Tally* b = &bch_tl[dec];
        if (good) {
          ++b->ok;
          b->iter_sum += iter;
          b->iter_max = std::max(b->iter_max, iter);
          if (!(ok && same)) rescued[dec].push_back(idx);
        } else {
          b->misses.push_back(idx);
          if (st == 1 || (ok && st == 0)) b->miscorrections.push_back(idx);
        }
      };
      // Bit-flip.
      ws_write(kWsRx, cw);
      bnf_m_rand_errors(kWsRx, nbits, e_bf, static_cast<int>(g.next() & 0x7FFFFFFF));
      tally(&bf, bnf_m_bf_decode(code, kWsRx, kWsOut, &iter, &flips), i, 0);
      // Hard min-sum.
      ws_write(kWsRx, cw);
      bnf_m_rand_errors(kWsRx, nbits, e_ms, static_cast<int>(g.next() & 0x7FFFFFFF));
      bnf_m_hard_llr(code, kWsRx, kLw);
      tally(&ms, bnf_m_ms_decode(code, 0, kLw, kWsOut, &iter), i, 1);
      // Soft min-sum, and hard min-sum on the centre read of the same channel.
      std::vector<uint32_t> r0;
      std::vector<uint32_t> r1;
      std::vector<uint32_t> r2;
      soft_reads(cw, nbits, e_soft, delta, g.next(), &r0, &r1, &r2);
      ws_write(kWsRd0, r0);
      ws_write(kWsRd1, r1);
      ws_write(kWsRd2, r2);
      bnf_m_combine(code, kWsRd0, kWsRd1, kWsRd2, kLw);
      tally(&sm, bnf_m_ms_decode(code, 1, kLw, kWsOut, &iter), i, 2);
      if (hard_ref && i < kHardRefCodewords) {
        bnf_m_hard_llr(code, kWsRd0, kLw);
        tally(&hr, bnf_m_ms_decode(code, 0, kLw, kWsOut, &iter), i, -1);
      }
    }
    print_line(job.cfg, job.index, rate, "bit-flip", e_bf, bf, n_cw, true);
    print_line(job.cfg, job.index, rate, "hard min-sum", e_ms, ms, n_cw, true);
    print_line(job.cfg, job.index, rate, "soft min-sum", e_soft, sm, n_cw, true);
    if (hard_ref)
      print_line(job.cfg, job.index, rate, "hard min-sum, soft ch.", e_soft, hr,
                 std::min(n_cw, kHardRefCodewords), false);
    const char* dec[] = {"bit-flip", "hard min-sum", "soft min-sum"};
    const char* tag[] = {"bf", "ms_hard", "ms_soft"};
    const int errs[] = {e_bf, e_ms, e_soft};
    const Tally* tl[] = {&bf, &ms, &sm};
    const std::string mtag = is_bch ? std::string("bch") : std::to_string(job.index);
    for (int k = 0; k < 3; ++k) {
      std::printf("MEASURE codec_%s_%s_%s %d/%d corrected at %d errors\n", job.cfg,
                  mtag.c_str(), tag[k], tl[k]->ok, n_cw, errs[k]);
      if (why.empty() && tl[k]->ok < kMinRate * n_cw)
        why = std::string(name) + " " + dec[k] + " below 99%";
    }
    for (int k = 0; is_bch && k < 3; ++k) {
      std::string what = std::string(dec[k]) + " + BCH";
      print_line(job.cfg, job.index, rate, what.c_str(), errs[k], bch_tl[k], n_cw, true);
      std::printf("  BCH step rescued %zu codewords:", rescued[k].size());
      for (int m : rescued[k]) std::printf(" %d", m);
      std::printf("\n");
      std::printf("MEASURE codec_%s_bch_%s_with_bch %d/%d corrected at %d errors\n", job.cfg,
                  tag[k], bch_tl[k].ok, n_cw, errs[k]);
      if (why.empty() && bch_tl[k].ok < kMinRate * n_cw)
        why = std::string(name) + " " + dec[k] + " with the BCH step below 99%";
    }
    // Soft decoding must correct more than hard decoding of the same centre reads.
    const int n_ref = std::min(n_cw, kHardRefCodewords);
    if (hard_ref && why.empty() &&
        static_cast<long>(sm.ok) * n_ref <= static_cast<long>(hr.ok) * n_cw)
      why = std::string(name) + " soft min-sum does not beat hard min-sum on its channel";
  }
  double secs =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
  std::printf("runtime %.1f s\n", secs);
  if (!why.empty()) {
    std::printf("TEST FAILED: codec_stats: %s\n", why.c_str());
    return 1;
  }
  std::printf("TEST PASSED: codec_stats\n");
  return 0;
}
