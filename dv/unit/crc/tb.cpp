#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgdr_crc_tb.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

namespace {

constexpr unsigned kDataW = 256;
constexpr unsigned kMaxBits = 8448;

struct Poly {
  const char* name;
  unsigned width;
  uint32_t poly;
};

// TS 38.212 section 5.1, low coefficients of each generator polynomial
const Poly kPolys[3] = {{"crc24a", 24, 0x864cfb}, {"crc24b", 24, 0x800063}, {"crc16", 16, 0x1021}};

// plain shift register, one message bit per step, first bit highest order
uint32_t crc_bitwise(const Poly& p, uint32_t init, const std::vector<uint8_t>& bits, size_t count) {
  const uint32_t mask = (1u << p.width) - 1u;
  uint32_t reg = init & mask;
  for (size_t i = 0; i < count; ++i) {
    uint32_t fb = ((reg >> (p.width - 1)) & 1u) ^ (i < bits.size() ? bits[i] : 0u);
    reg = (reg << 1) & mask;
    if (fb) reg ^= p.poly;
  }
  return reg;
}

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;

  void expect(bool ok, const std::string& what) {
    ++checks;
    if (ok) return;
    if (mismatches < 20) std::printf("mismatch: %s\n", what.c_str());
    ++mismatches;
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* ctx) : top_(new Vgdr_crc_tb(ctx)) {}

  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->load_i = 0;
    top_->valid_i = 0;
    top_->init_i = 0;
    top_->bits_i = 0;
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_ni = 1;
    tick();
  }

  void tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
  }

  void load(uint32_t init) {
    top_->load_i = 1;
    top_->init_i = init & 0xffffffu;
    tick();
    top_->load_i = 0;
  }

  // word w carries message bits 256w .. 256w + 255, bit i of the word first
  void word(const std::vector<uint8_t>& bits, size_t w, unsigned valid_bits, std::mt19937_64& rng) {
    for (unsigned j = 0; j < kDataW / 32; ++j) top_->data_i[j] = 0;
    for (unsigned i = 0; i < kDataW; ++i) {
      // bits beyond the count carry noise that the unit must ignore
      uint32_t b = (i < valid_bits) ? bits[w * kDataW + i] : uint32_t(rng() & 1u);
      if (b) top_->data_i[i / 32] |= 1u << (i % 32);
    }
    top_->bits_i = valid_bits;
    top_->valid_i = 1;
    tick();
    top_->valid_i = 0;
  }

  uint32_t crc(unsigned p) const {
    if (p == 0) return top_->crc24a_o;
    if (p == 1) return top_->crc24b_o;
    return top_->crc16_o;
  }

  bool zero(unsigned p) const { return (top_->zero_o >> p) & 1u; }

  void idle(unsigned cycles) {
    for (unsigned i = 0; i < cycles; ++i) tick();
  }

  void final_eval() { top_->final(); gdr_write_coverage(top_->contextp()); }

 private:
  std::unique_ptr<Vgdr_crc_tb> top_;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  Bench bench(ctx.get());
  std::mt19937_64 rng(0x5eed0c7cu);
  Stats stats;

  bench.reset();

  // kinds: 0 valid codeword for one polynomial, 1 the same with one flipped
  // bit, 2 random bits, 3 random with a random initial remainder and a save
  // and restore of the remainder part way through
  for (unsigned n = 1; n <= kMaxBits; ++n) {
    for (unsigned kind = 0; kind < 4; ++kind) {
      const unsigned target = unsigned(rng() % 3);
      std::vector<uint8_t> bits(((n + kDataW - 1) / kDataW) * kDataW, 0);
      for (unsigned i = 0; i < n; ++i) bits[i] = uint8_t(rng() & 1u);
      if (kind <= 1 && n > kPolys[target].width) {
        const unsigned w = kPolys[target].width;
        uint32_t parity = crc_bitwise(kPolys[target], 0, bits, n - w);
        for (unsigned i = 0; i < w; ++i) bits[n - w + i] = uint8_t((parity >> (w - 1 - i)) & 1u);
        if (kind == 1) bits[rng() % n] ^= 1u;
      }
      const uint32_t init = (kind == 3) ? uint32_t(rng() & 0xffffffu) : 0u;
      const size_t words = (n + kDataW - 1) / kDataW;
      const size_t split = (kind == 3 && words > 1) ? size_t(1 + rng() % (words - 1)) : words;

      bench.load(init);
      for (size_t w = 0; w < words; ++w) {
        if (w == split) {
          // the remainder leaves the units and comes back through init, the
          // way a transport block continues after another queue's release
          const uint32_t saved = bench.crc(0);
          stats.expect(saved == crc_bitwise(kPolys[0], init, bits, w * kDataW),
                       "crc24a at split, length " + std::to_string(n));
          stats.expect(bench.crc(1) == crc_bitwise(kPolys[1], init, bits, w * kDataW),
                       "crc24b at split, length " + std::to_string(n));
          stats.expect(bench.crc(2) == crc_bitwise(kPolys[2], init & 0xffffu, bits, w * kDataW),
                       "crc16 at split, length " + std::to_string(n));
          bench.load(saved);
          for (size_t v = w; v < words; ++v) {
            unsigned valid_bits = (v + 1 == words) ? unsigned(n - v * kDataW) : kDataW;
            bench.word(bits, v, valid_bits, rng);
            if (rng() % 4 == 0) bench.idle(unsigned(rng() % 3));
          }
          // all three units restart from the saved crc24a value
          std::vector<uint8_t> tail(bits.begin() + long(w * kDataW), bits.end());
          const size_t tail_bits = n - w * kDataW;
          for (unsigned p = 0; p < 3; ++p) {
            const uint32_t restart = saved & ((1u << kPolys[p].width) - 1u);
            std::string where = std::string(kPolys[p].name) + " continued, length " + std::to_string(n);
            stats.expect(bench.crc(p) == crc_bitwise(kPolys[p], restart, tail, tail.size()), where + " remainder");
            stats.expect(bench.zero(p) == (crc_bitwise(kPolys[p], restart, tail, tail_bits) == 0),
                         where + " zero flag");
          }
          break;
        }
        unsigned valid_bits = (w + 1 == words) ? unsigned(n - w * kDataW) : kDataW;
        bench.word(bits, w, valid_bits, rng);
        if (rng() % 4 == 0) bench.idle(unsigned(rng() % 3));
      }
      if (split < words) continue;

      for (unsigned p = 0; p < 3; ++p) {
        const uint32_t pinit = init & ((1u << kPolys[p].width) - 1u);
        // trailing zeros of the last word scale the remainder but never
        // change whether it is zero
        uint32_t padded = crc_bitwise(kPolys[p], pinit, bits, words * kDataW);
        uint32_t exact = crc_bitwise(kPolys[p], pinit, bits, n);
        std::string where = std::string(kPolys[p].name) + " length " + std::to_string(n) + " kind " +
                            std::to_string(kind);
        stats.expect(bench.crc(p) == padded, where + " remainder");
        stats.expect(bench.zero(p) == (exact == 0), where + " zero flag");
        if (kind == 0 && p == target && n > kPolys[p].width) stats.expect(bench.zero(p), where + " codeword");
        if (kind == 1 && p == target && n > kPolys[p].width) stats.expect(!bench.zero(p), where + " error");
      }
    }
  }

  bench.final_eval();
  std::printf("unit-crc: %llu checks, %llu mismatches (lengths 1 to %u, every length)\n",
              (unsigned long long)stats.checks, (unsigned long long)stats.mismatches, kMaxBits);
  return (stats.mismatches == 0 && stats.checks > 0) ? 0 : 1;
}
