#pragma once

#include <bitset>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "gdr_dut.h"
#include "gdr_sim.h"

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

// Engine, prefetch and parser activity of the core, followed through its
// probes. A prefetch is pending from the reservation that grants COMBINE
// until its last data word has reached the front end.
class CoreWatch : public Agent {
 public:
  static constexpr int kNoHeader = -1;

  explicit CoreWatch(Sim& sim) : sim_(sim) {
    engine_jid_[0] = engine_jid_[1] = -1;
    sim.add(this);
  }

  void sample() override {
    if (sim_.in_reset()) {
      return;
    }
    const CoreProbes& probes = sim_.dut().probes;
    if (probes.desc) {
      accepted[probes.desc_jid >> 5]++;
    }
    both_busy_cycles += engine_jid_[0] >= 0 && engine_jid_[1] >= 0;
    for (int e = 0; e < 2; e++) {
      busy_cycles[e] += engine_jid_[e] >= 0;
      if (probes.done[e]) {
        if (engine_jid_[e] != static_cast<int>(probes.done_jid[e])) {
          sim_.fail("engine " + std::to_string(e) + " reports job " + hex(probes.done_jid[e]) +
                    " done, the probes saw job " + hex(static_cast<uint32_t>(engine_jid_[e])) + " start");
        }
        engine_jid_[e] = -1;
      }
      if (probes.start[e]) {
        engine_jid_[e] = static_cast<int>(probes.start_jid[e]);
      }
    }
    if (probes.harq_rsp) {
      action[probes.harq_jid] = probes.harq_act;
      combines[probes.harq_jid >> 5] += probes.harq_act == 1;
      if (probes.harq_act == 1) {
        pending[probes.harq_jid] = kNoHeader;
      }
    }
    if (probes.pf_hdr) {
      const int words = 64 * static_cast<int>(std::bitset<16>(probes.pf_written).count());
      header_mask[probes.pf_hdr_jid] = probes.pf_written;
      header_cycle[probes.pf_hdr_jid] = sim_.cycle();
      if (words == 0) {
        pending.erase(probes.pf_hdr_jid);
      } else {
        owed_.push_back(std::make_pair(probes.pf_hdr_jid, words));
        pending[probes.pf_hdr_jid] = words;
      }
    }
    if (probes.pf_data) {
      if (owed_.empty()) {
        sim_.fail("prefetch data word without a header that owes it");
      } else {
        std::pair<uint32_t, int>& head = owed_.front();
        pending[head.first] = --head.second;
        if (head.second == 0) {
          pending.erase(head.first);
          owed_.pop_front();
        }
      }
    }
    for (int q = 0; q < 16; q++) {
      if (((probes.flush_active >> q) & 1u) && flush_cycle[q] == 0) {
        flush_cycle[q] = sim_.cycle();
        flush_engines[q] = decoding(q);
        flush_pending[q] = pending_of(q);
        flush_ahead[q] = ((probes.ahead_pending >> q) & 1u) != 0;
      }
    }
  }

  // engines decoding a job of the queue
  int decoding(int queue) const {
    int count = 0;
    for (int e = 0; e < 2; e++) {
      count += engine_jid_[e] >= 0 && (engine_jid_[e] >> 5) == queue;
    }
    return count;
  }

  std::vector<uint32_t> pending_of(int queue) const {
    std::vector<uint32_t> jids;
    for (const auto& entry : pending) {
      if (static_cast<int>(entry.first >> 5) == queue) {
        jids.push_back(entry.first);
      }
    }
    return jids;
  }

  // jid to words still owed, kNoHeader before the header
  std::map<uint32_t, int> pending;
  std::map<uint32_t, int> action;
  std::map<uint32_t, uint32_t> header_mask;
  std::map<uint32_t, uint64_t> header_cycle;
  uint64_t accepted[16] = {};
  uint64_t combines[16] = {};
  uint64_t busy_cycles[2] = {0, 0};
  uint64_t both_busy_cycles = 0;
  uint64_t flush_cycle[16] = {};
  int flush_engines[16] = {};
  std::vector<uint32_t> flush_pending[16];
  bool flush_ahead[16] = {};

 private:
  Sim& sim_;
  int engine_jid_[2];
  std::deque<std::pair<uint32_t, int>> owed_;
};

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
