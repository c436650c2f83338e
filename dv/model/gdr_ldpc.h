#pragma once

#include <cstdint>
#include <vector>

namespace gdr {

constexpr int kLlrMax = 31;
constexpr int kPostMax = 127;
constexpr int kMagMax = 31;
constexpr int kMinSumOffset = 1;

inline int sat6(int x) {
  return x > kLlrMax ? kLlrMax : (x < -kLlrMax ? -kLlrMax : x);
}

inline int sat8(int x) {
  return x > kPostMax ? kPostMax : (x < -kPostMax ? -kPostMax : x);
}

// One code block for the engine. posterior holds cols * zc initial values
// (cols = Kb + layers), codeword bit c * zc + l at index c * zc + l, each in
// -127..127. ils must be the set index of zc, layers 4 to Mb, iter_limit
// the effective limit (1 to 31).
struct DecodeInput {
  int bg = 1;
  int zc = 0;
  int ils = 0;
  int layers = 0;
  int iter_limit = 0;
  bool et_en = false;
  std::vector<int> posterior;
};

// hard holds cols * zc hard decisions at stop, in the same layout as the
// posterior. iterations and converged follow the early-termination rules.
struct DecodeResult {
  std::vector<uint8_t> hard;
  int iterations = 0;
  bool converged = false;
};

// Bit-exact layered offset min-sum of the engine. Throws
// std::invalid_argument on an input outside the ranges above.
DecodeResult decode_cb(const DecodeInput& input);

int active_cols(int bg, int layers);

}  // namespace gdr
