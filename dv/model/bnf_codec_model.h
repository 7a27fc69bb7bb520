// Basalt-NFC LDPC codec reference model.
//
// Written from the codec specification (the LDPC codec page): code-table image loader, encoder,
// H*c check, bit-flip decoder (BF_LAG = 4), layered offset min-sum decoder, soft-read combiner,
// CRC-32, randomizer and a seeded error injector. Bits are held one per byte (0 or 1), codeword
// bit n = bit n mod Z of block column n / Z. LLR inputs of the min-sum decoder are the 3-bit
// values {sign, mag[1:0]} of the specification.
#ifndef BNF_CODEC_MODEL_H
#define BNF_CODEC_MODEL_H

#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace bnf {

constexpr int kBfLag = 4;          // bit-flip syndrome update lag in block columns
constexpr int kRowWMax = 64;       // edges per layer (6-bit idx)
constexpr int kPosteriorMax = 127; // posterior and Q saturation, [-127, 127]
constexpr int kMagMax = 31;        // check-message magnitude, 5 bits
constexpr int kColBase = 16;       // first column-major entry of a code-table image
constexpr int kFlipsMax = 65535;   // bit-flip flip count saturation

// Codec registers (the reset values are the specification's "Default settings").
struct CodecCfg {
  int bf_max_iter = 12;
  int bf_thr_w[3] = {48, 16, 10};
  int bf_thr_t[4] = {4, 3, 3, 2};
  int ms_max_iter = 20;
  int ms_offset = 1;
  int ms_hard_mag = 8;
  int ms_soft_mag[4] = {1, 2, 5, 10};
  // SOFT_LLR[t], t = {b2, b1, b0}: value {sign, mag[1:0]}.
  int soft_llr[8] = {3, 4, 0, 4, 1, 5, 0, 7};
};

struct Circulant {
  int row;
  int col;
  int shift;
};

struct RowEntry {
  bool valid;  // false: bubble
  int col;
  int shift;
};

struct Code {
  bool loaded = false;
  int z_log2 = 0;
  int z = 0;
  int m_b = 0;
  int n_b = 0;
  int k_b = 0;
  int n_col = 0;
  int n_row = 0;
  int bch_t = 0;  // outer BCH strength, header word 2 [19:16] (the Outer BCH code page)
  std::vector<std::vector<Circulant>> by_col;   // per block column, by block row ascending
  std::vector<std::vector<RowEntry>> by_layer;  // per layer, in lane order, bubbles included
  int n_bits() const { return n_b * z; }
  int k_bits() const { return k_b * z; }
};

// Loads an image (word address 0 first). Returns 0 or a negative code with *err set.
int load_code_words(const std::vector<uint32_t>& words, Code* code, std::string* err);
// Loads a .hex image file (one 8-digit hex word per line, "//" comment lines).
int load_code_file(const std::string& path, Code* code, std::string* err);

// cw gets all N_b*Z bits; info (K_b*Z bits) may alias cw.
void encode(const Code& code, const uint8_t* info, uint8_t* cw);
// True when H*c = 0.
bool check(const Code& code, const uint8_t* cw);

struct BfResult {
  bool ok;
  int iter;
  int flips;
};
// out gets the final hard bits of all N_b*Z bits, also on failure.
BfResult bf_decode(const Code& code, const CodecCfg& cfg, const uint8_t* in, uint8_t* out);

struct MsResult {
  bool ok;
  int iter;
};
// llr: N_b*Z 3-bit inputs {sign, mag[1:0]}; a hard job uses the sign only. out gets the final
// hard decisions of all N_b*Z bits, also on failure.
MsResult ms_decode(const Code& code, const CodecCfg& cfg, bool soft, const uint8_t* llr,
                   uint8_t* out);

// {bit, 2'b00} per bit.
void hard_llr(size_t n, const uint8_t* bits, uint8_t* llr);
// SOFT_LLR[{b2, b1, b0}] per bit.
void combine(const CodecCfg& cfg, size_t n, const uint8_t* b0, const uint8_t* b1,
             const uint8_t* b2, uint8_t* llr);

// zlib CRC-32 of n bytes.
uint32_t crc32(const uint8_t* data, size_t n);

// The page-data randomizer: x^23 + x^18 + 1 Fibonacci LFSR.
class Prbs23 {
 public:
  explicit Prbs23(uint32_t seed);
  int next();  // the next output bit
 private:
  uint32_t state_;
};
// XORs the first nbits bits with the sequence from seed (seed[22:0], zero replaced by 1).
void randomize(uint8_t* bits, size_t nbits, uint32_t seed);

// SplitMix64: the model's seeded random stream (stimulus and error injection).
class SplitMix64 {
 public:
  explicit SplitMix64(uint64_t seed) : state_(seed) {}
  uint64_t next();
  uint64_t below(uint64_t n);  // uniform in [0, n)
  double uniform();            // uniform in [0, 1)
 private:
  uint64_t state_;
};
// Flips nerr distinct bits among the first nbits, chosen from seed.
void rand_errors(uint8_t* bits, size_t nbits, int nerr, uint64_t seed);

}  // namespace bnf

#endif  // BNF_CODEC_MODEL_H
