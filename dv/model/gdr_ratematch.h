#pragma once

#include <cstdint>
#include <vector>

#include "gdr_ldpc.h"

namespace gdr {

constexpr int kHarqPageLlrs = 2688;
constexpr int kMaxCbPages = 10;
constexpr int kMaxRepeats = 32;

// Geometry of one code block. Circular-buffer position j holds codeword bit
// j + 2 zc.
struct CbGeometry {
  int bg = 1;
  int zc = 0;
  int ils = 0;
  int ncb = 0;
  int filler = 0;

  int kb() const;
  int n() const;       // (Nb - 2) zc
  int k() const;       // Kb zc
  int kprime() const;  // k - filler
  int filler_start() const;  // first filler position of the circular buffer
  int filler_end() const;    // one past the last
  bool is_filler(int position) const;
  int transmitted_span() const;  // ncb - filler
  int pages() const;             // ceil(ncb / 2688)
};

int k0(int bg, int rv, int ncb, int zc);

// New soft values of one transmission. value[j] is the sat6 of the exact sum
// of every copy that reached position j, reached[j] tells whether any did.
struct Recovered {
  std::vector<int> value;
  std::vector<uint8_t> reached;
  int highest = -1;
};

// De-interleaves and de-selects e input LLRs (8-bit, reduced with sat6 on
// entry). e must be a multiple of qm.
Recovered rate_recover(const CbGeometry& geom, int rv, int qm,
                       const std::vector<int8_t>& llrs);

// The de-interleaved sequence e(k) of TS 38.212 section 5.4.2.2 undone.
std::vector<int> deinterleave(const std::vector<int>& r, int qm);

// Circular-buffer position of every step of the bit selection walk.
std::vector<int> selection_walk(const CbGeometry& geom, int k0_value,
                                int steps);

enum class HarqAction { kNone, kCombine, kAppend };

// Stored soft bits of one code block, pages() pages of 2,688 positions
struct CbSoft {
  std::vector<int> value;
  std::vector<uint8_t> written;

  void reset(int pages);
  bool page_written(int page) const;
};

// Combined circular buffer of a job and the pages its write-back covers
struct Combined {
  std::vector<int> value;     // ncb entries, zero where no soft bit
  std::vector<uint8_t> soft;  // ncb entries, one where a soft bit exists
  int highest = -1;
  std::vector<uint8_t> touched;  // pages() entries
};

// stored may be null for kNone and kAppend.
Combined combine(const CbGeometry& geom, const Recovered& fresh,
                 HarqAction action, const CbSoft* stored);

// Writes the touched pages back whole and sets their written flags.
void write_back(const CbGeometry& geom, const Combined& combined,
                CbSoft& stored);

// Active columns and layers from the highest soft position
int active_columns(const CbGeometry& geom, int highest);
int active_layers(const CbGeometry& geom, int highest);

// Engine input for a combined buffer
DecodeInput initial_posterior(const CbGeometry& geom,
                              const Combined& combined, int iter_limit,
                              bool et_en);

}  // namespace gdr
