#pragma once

#include <cstdint>
#include <vector>

#include "gdr_model.h"
#include "gdr_sim.h"

namespace gdr_tb {

// A transport block as the transmitter built it
struct TransportBlock {
  uint32_t id = 0;
  int bg = 1;
  int a = 0;
  gdr::Segmentation seg;
  std::vector<uint8_t> payload;                 // a bits
  std::vector<std::vector<uint8_t>> codewords;  // per code block, Nb zc bits

  int cb_count() const { return seg.c; }
  int n() const;  // circular buffer size of a full buffer
};

TransportBlock make_transport_block(uint32_t id, int bg, int a, Rng& rng);

// One transmission of a code block. ncb 0 means the full buffer.
struct Transmission {
  int rv = 0;
  int qm = 2;
  int e = 0;
  int ncb = 0;
  double snr_db = 100.0;  // 100 and above gives noise-free LLRs
};

// E for a code rate, rounded to a multiple of qm
int e_for_rate(const TransportBlock& tb, double rate, int qm);

// Rate-matched bits of TS 38.212 section 5.4.2, in transmission order
std::vector<uint8_t> rate_match(const TransportBlock& tb, int cb,
                                const Transmission& tx);

std::vector<int8_t> channel_llrs(const std::vector<uint8_t>& bits, int qm,
                                 double snr_db, uint64_t seed);

struct CodeBlockJob {
  gdr::Descriptor desc;
  std::vector<int8_t> llrs;
};

// Descriptor fields that follow from the block. The caller sets the tag,
// HARQ fields and iteration limit.
CodeBlockJob make_cb_job(const TransportBlock& tb, int cb,
                         const Transmission& tx, uint64_t seed);

// Smallest transport block size of the graph whose segmentation gives zc
int tbs_for_zc(int bg, int zc, int cb_count);

}  // namespace gdr_tb
