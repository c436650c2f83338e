#pragma once

#include <array>
#include <cstdint>

namespace gdr {

constexpr int kDescBytes = 64;
constexpr int kCplBytes = 16;

// Descriptor fields in the word layout of the interface chapter
struct Descriptor {
  uint32_t tag = 0;
  int zc = 0;
  int bg = 1;  // 1 or 2 (the field holds bg - 1)
  int rv = 0;
  int qm = 0;
  int e = 0;
  int ncb = 0;
  int filler = 0;
  int tbs = 0;
  int cb_count = 0;
  int cb_index = 0;
  int harq_proc = 0;
  bool ndi = false;
  bool harq_en = false;
  bool et_en = false;
  int iter_limit = 0;
  int generation = 0;
  uint64_t llr_addr = 0;
  uint64_t out_addr = 0;
};

Descriptor unpack_descriptor(const uint8_t* raw);
std::array<uint8_t, kDescBytes> pack_descriptor(const Descriptor& desc);

enum Status : int {
  kStOk = 0,
  kStErrBg = 1,
  kStErrZc = 2,
  kStErrQm = 3,
  kStErrE = 4,
  kStErrNcb = 5,
  kStErrFiller = 6,
  kStErrCbSeq = 7,
  kStErrIter = 8,
  kStErrHarqGeom = 9,
  kStErrLlrCount = 10,
  kStErrPool = 11,
  kStErrDescBus = 12,
  kStErrLlrBus = 13,
  kStErrOutBus = 14,
  kStErrHarqBus = 15,
  kStFlushed = 16,
  kStErrAddr = 17,
};

// Completion record, 16 bytes
struct Completion {
  uint32_t tag = 0;
  int status = kStOk;
  bool cb_crc_ok = false;
  bool tb_crc_ok = false;
  bool tb_last = false;
  bool harq_stored = false;
  bool converged = false;
  int iterations = 0;
  int queue = 0;
  int ring_index = 0;
  uint32_t cycles = 0;
};

Completion unpack_completion(const uint8_t* raw);
std::array<uint8_t, kCplBytes> pack_completion(const Completion& cpl);

}  // namespace gdr
