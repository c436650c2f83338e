#pragma once

#include <cstdint>

#include "gdr_dut.h"

// Field positions of the packed structs of gdr_pkg that the probes decode.
// The job identity leads each struct.
namespace gdr_tb {

constexpr int kJidBits = 9;
constexpr int kEngJobBits = 53;     // gdr_eng_job_t
constexpr int kEngDoneBits = 42;    // gdr_eng_done_t
constexpr int kHarqReqBits = 52;    // gdr_harq_req_t
constexpr int kHarqRspActLsb = 8;   // act of gdr_harq_rsp_t
constexpr int kPfHdrWrittenBits = 10;

inline uint32_t leading_jid(uint64_t value, int width) {
  return static_cast<uint32_t>(value >> (width - kJidBits)) & ((1u << kJidBits) - 1u);
}

}  // namespace gdr_tb

// Defines function(root, value, 0), which reads member into value and returns
// true when the model has that member, and returns false otherwise
#define GDR_OPTIONAL_NET(function, member)                                  \
  template <class Root>                                                     \
  auto function(const Root& root, uint64_t& value, int)                     \
      ->decltype(static_cast<void>(root.member), true) {                    \
    value = static_cast<uint64_t>(root.member);                             \
    return true;                                                            \
  }                                                                         \
  template <class Root>                                                     \
  bool function(const Root&, uint64_t&, long) {                             \
    return false;                                                           \
  }

// CORE(net) names a net of the core instance of the wrapper's top
#define GDR_SAMPLE_PROBES(probes)                                                              \
  do {                                                                                         \
    (probes).desc = CORE(desc_valid) && CORE(desc_ready);                                      \
    (probes).desc_jid = CORE(desc_jid);                                                        \
    for (int e = 0; e < 2; e++) {                                                              \
      (probes).start[e] = CORE(start_valid)[e] && CORE(start_ready)[e];                        \
      (probes).start_jid[e] = leading_jid(CORE(start_job)[e], kEngJobBits);                    \
      (probes).done[e] = CORE(done_valid)[e];                                                  \
      (probes).done_jid[e] = leading_jid(CORE(done)[e], kEngDoneBits);                         \
    }                                                                                          \
    (probes).harq_rsp = CORE(harq_rsp_valid);                                                  \
    (probes).harq_jid = leading_jid(CORE(harq_req), kHarqReqBits);                             \
    (probes).harq_act = static_cast<int>((CORE(harq_rsp) >> kHarqRspActLsb) & 3u);             \
    (probes).pf_hdr = CORE(pf_hdr_valid) && CORE(pf_hdr_ready);                                \
    (probes).pf_hdr_jid = static_cast<uint32_t>(CORE(pf_hdr) >> kPfHdrWrittenBits) & 0x1ffu;   \
    (probes).pf_written = static_cast<uint32_t>(CORE(pf_hdr)) & ((1u << kPfHdrWrittenBits) - 1u); \
    (probes).pf_data = CORE(pf_data_valid) && CORE(pf_data_ready);                             \
    (probes).flush_active = CORE(flush_active);                                                \
    uint64_t optional = 0;                                                                     \
    (probes).has_ahead = read_ahead_pending(*top_->rootp, optional, 0);                        \
    (probes).ahead_pending = static_cast<uint32_t>(optional);                                  \
    read_ahead_pages(*top_->rootp, optional, 0);                                               \
    (probes).ahead_pages = static_cast<uint32_t>(optional);                                    \
  } while (0)
