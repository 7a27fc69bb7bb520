// DPI-C interface of the codec reference model (package bnf_model_pkg, bnf_model_pkg.sv).
//
// State: up to four loaded codes, the codec registers, 16 bit workspaces (32,768 bits each as
// 32-bit words, bit n in word n / 32 bit n % 32) and 8 LLR workspaces (32,768 3-bit values).
// A call with an index out of range, or on a code that is not loaded, is a testbench error:
// it is reported on stderr and stops the program, so it can never pass unnoticed. Plain C
// types only, so a C++ program (the statistics runner) calls the same functions.
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "bnf_codec_model.h"

namespace {

constexpr int kNumCodes = 4;
constexpr int kNumWs = 16;
constexpr int kNumLw = 8;
constexpr int kWsBits = 32768;
constexpr int kWsWords = kWsBits / 32;

struct State {
  bnf::Code codes[kNumCodes];
  bnf::CodecCfg cfg;
  std::vector<uint32_t> ws[kNumWs];
  std::vector<uint8_t> lw[kNumLw];
  State() {
    for (auto& w : ws) w.assign(kWsWords, 0);
    for (auto& l : lw) l.assign(kWsBits, 0);
  }
};

State& st() {
  static State s;
  return s;
}

[[noreturn]] void die(const char* fn, const std::string& what) {
  std::fprintf(stderr, "bnf_model: %s: %s\n", fn, what.c_str());
  std::fflush(stderr);
  std::abort();
}

const bnf::Code& code_at(const char* fn, int code) {
  if (code < 0 || code >= kNumCodes) die(fn, "code index " + std::to_string(code));
  const bnf::Code& c = st().codes[code];
  if (!c.loaded) die(fn, "code " + std::to_string(code) + " not loaded");
  return c;
}

std::vector<uint32_t>& ws_at(const char* fn, int ws) {
  if (ws < 0 || ws >= kNumWs) die(fn, "workspace " + std::to_string(ws));
  return st().ws[ws];
}

std::vector<uint8_t>& lw_at(const char* fn, int lw) {
  if (lw < 0 || lw >= kNumLw) die(fn, "LLR workspace " + std::to_string(lw));
  return st().lw[lw];
}

void check_bits(const char* fn, long nbits) {
  if (nbits < 0 || nbits > kWsBits) die(fn, "bit count " + std::to_string(nbits));
}

std::vector<uint8_t> unpack(const std::vector<uint32_t>& w, int nbits) {
  std::vector<uint8_t> b(nbits);
  for (int n = 0; n < nbits; ++n) b[n] = static_cast<uint8_t>((w[n >> 5] >> (n & 31)) & 1u);
  return b;
}

void pack(const std::vector<uint8_t>& b, std::vector<uint32_t>* w) {
  for (size_t n = 0; n < b.size(); ++n) {
    uint32_t m = 1u << (n & 31);
    if (b[n] & 1)
      (*w)[n >> 5] |= m;
    else
      (*w)[n >> 5] &= ~m;
  }
}

}  // namespace

extern "C" {

int bnf_m_load_code(int code, const char* path) {
  if (code < 0 || code >= kNumCodes) {
    std::fprintf(stderr, "bnf_model: bnf_m_load_code: code index %d\n", code);
    return -1;
  }
  std::string err;
  bnf::Code c;
  int rc = bnf::load_code_file(path ? path : "", &c, &err);
  if (rc != 0) {
    std::fprintf(stderr, "bnf_model: bnf_m_load_code: %s: %s\n", path ? path : "", err.c_str());
    st().codes[code] = bnf::Code();
    return rc;
  }
  st().codes[code] = c;
  return 0;
}

int bnf_m_code_field(int code, int field) {
  const bnf::Code& c = code_at("bnf_m_code_field", code);
  switch (field) {
    case 0: return c.z_log2;
    case 1: return c.m_b;
    case 2: return c.n_b;
    case 3: return c.k_b;
    case 4: return c.n_col;
    case 5: return c.n_row;
    case 6: return c.bch_t;
    default: die("bnf_m_code_field", "field " + std::to_string(field));
  }
}

void bnf_m_ws_clear(int ws) {
  std::vector<uint32_t>& w = ws_at("bnf_m_ws_clear", ws);
  std::fill(w.begin(), w.end(), 0u);
}

void bnf_m_ws_set(int ws, int idx, unsigned int w) {
  std::vector<uint32_t>& v = ws_at("bnf_m_ws_set", ws);
  if (idx < 0 || idx >= kWsWords) die("bnf_m_ws_set", "word index " + std::to_string(idx));
  v[idx] = w;
}

unsigned int bnf_m_ws_get(int ws, int idx) {
  std::vector<uint32_t>& v = ws_at("bnf_m_ws_get", ws);
  if (idx < 0 || idx >= kWsWords) die("bnf_m_ws_get", "word index " + std::to_string(idx));
  return v[idx];
}

void bnf_m_lw_set(int lw, int n, int v) {
  std::vector<uint8_t>& l = lw_at("bnf_m_lw_set", lw);
  if (n < 0 || n >= kWsBits) die("bnf_m_lw_set", "entry " + std::to_string(n));
  l[n] = static_cast<uint8_t>(v & 7);
}

int bnf_m_lw_get(int lw, int n) {
  std::vector<uint8_t>& l = lw_at("bnf_m_lw_get", lw);
  if (n < 0 || n >= kWsBits) die("bnf_m_lw_get", "entry " + std::to_string(n));
  return l[n];
}

void bnf_m_set_cfg(int key, int value) {
  bnf::CodecCfg& c = st().cfg;
  if (key == 0) {
    c.bf_max_iter = value;
  } else if (key >= 1 && key <= 3) {
    c.bf_thr_w[key - 1] = value;
  } else if (key >= 4 && key <= 7) {
    c.bf_thr_t[key - 4] = value;
  } else if (key == 8) {
    c.ms_max_iter = value;
  } else if (key == 9) {
    c.ms_offset = value;
  } else if (key == 10) {
    c.ms_hard_mag = value;
  } else if (key >= 11 && key <= 14) {
    c.ms_soft_mag[key - 11] = value;
  } else if (key >= 15 && key <= 22) {
    c.soft_llr[key - 15] = value;
  } else {
    die("bnf_m_set_cfg", "key " + std::to_string(key));
  }
}

void bnf_m_encode(int code, int ws_info, int ws_cw) {
  const bnf::Code& c = code_at("bnf_m_encode", code);
  std::vector<uint8_t> info = unpack(ws_at("bnf_m_encode", ws_info), c.k_bits());
  std::vector<uint8_t> cw(c.n_bits());
  bnf::encode(c, info.data(), cw.data());
  pack(cw, &ws_at("bnf_m_encode", ws_cw));
}

int bnf_m_check(int code, int ws_cw) {
  const bnf::Code& c = code_at("bnf_m_check", code);
  std::vector<uint8_t> cw = unpack(ws_at("bnf_m_check", ws_cw), c.n_bits());
  return bnf::check(c, cw.data()) ? 1 : 0;
}

int bnf_m_bf_decode(int code, int ws_in, int ws_out, int* iter, int* flips) {
  const bnf::Code& c = code_at("bnf_m_bf_decode", code);
  std::vector<uint8_t> in = unpack(ws_at("bnf_m_bf_decode", ws_in), c.n_bits());
  std::vector<uint8_t> out(c.n_bits());
  bnf::BfResult r = bnf::bf_decode(c, st().cfg, in.data(), out.data());
  pack(out, &ws_at("bnf_m_bf_decode", ws_out));
  *iter = r.iter;
  *flips = r.flips;
  return r.ok ? 1 : 0;
}

void bnf_m_hard_llr(int code, int ws, int lw) {
  const bnf::Code& c = code_at("bnf_m_hard_llr", code);
  std::vector<uint8_t> b = unpack(ws_at("bnf_m_hard_llr", ws), c.n_bits());
  std::vector<uint8_t>& l = lw_at("bnf_m_hard_llr", lw);
  bnf::hard_llr(b.size(), b.data(), l.data());
}

void bnf_m_combine(int code, int ws0, int ws1, int ws2, int lw) {
  const bnf::Code& c = code_at("bnf_m_combine", code);
  std::vector<uint8_t> b0 = unpack(ws_at("bnf_m_combine", ws0), c.n_bits());
  std::vector<uint8_t> b1 = unpack(ws_at("bnf_m_combine", ws1), c.n_bits());
  std::vector<uint8_t> b2 = unpack(ws_at("bnf_m_combine", ws2), c.n_bits());
  std::vector<uint8_t>& l = lw_at("bnf_m_combine", lw);
  bnf::combine(st().cfg, b0.size(), b0.data(), b1.data(), b2.data(), l.data());
}

int bnf_m_ms_decode(int code, int is_soft, int lw, int ws_out, int* iter) {
  const bnf::Code& c = code_at("bnf_m_ms_decode", code);
  std::vector<uint8_t>& l = lw_at("bnf_m_ms_decode", lw);
  std::vector<uint8_t> out(c.n_bits());
  bnf::MsResult r = bnf::ms_decode(c, st().cfg, is_soft != 0, l.data(), out.data());
  pack(out, &ws_at("bnf_m_ms_decode", ws_out));
  *iter = r.iter;
  return r.ok ? 1 : 0;
}

unsigned int bnf_m_crc32(int ws, int nbytes) {
  check_bits("bnf_m_crc32", 8L * nbytes);
  const std::vector<uint32_t>& w = ws_at("bnf_m_crc32", ws);
  std::vector<uint8_t> bytes(nbytes);
  for (int b = 0; b < nbytes; ++b) bytes[b] = static_cast<uint8_t>(w[b >> 2] >> (8 * (b & 3)));
  return bnf::crc32(bytes.data(), bytes.size());
}

void bnf_m_randomize(int ws, int nbits, int seed) {
  check_bits("bnf_m_randomize", nbits);
  std::vector<uint32_t>& w = ws_at("bnf_m_randomize", ws);
  std::vector<uint8_t> b = unpack(w, nbits);
  bnf::randomize(b.data(), b.size(), static_cast<uint32_t>(seed));
  pack(b, &w);
}

void bnf_m_rand_errors(int ws, int nbits, int nerr, int seed) {
  check_bits("bnf_m_rand_errors", nbits);
  if (nerr < 0 || nerr > nbits) die("bnf_m_rand_errors", "error count " + std::to_string(nerr));
  std::vector<uint32_t>& w = ws_at("bnf_m_rand_errors", ws);
  std::vector<uint8_t> b = unpack(w, nbits);
  bnf::rand_errors(b.data(), b.size(), nerr, static_cast<uint32_t>(seed));
  pack(b, &w);
}

}  // extern "C"
