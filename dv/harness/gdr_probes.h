#pragma once

#include <bitset>
#include <cstdint>
#include <cstdio>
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
        done_cycle[probes.done_jid[e]] = sim_.cycle();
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
    ahead_hits[probes.pf_hdr_jid >> 5] += probes.ahead_hit;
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
  // cycle of each job's last done on an engine
  std::map<uint32_t, uint64_t> done_cycle;
  uint64_t accepted[16] = {};
  uint64_t combines[16] = {};
  // combining jobs served from the prefetch buffer, by the queue of the last header
  uint64_t ahead_hits[16] = {};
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
    (probes).ahead_hit = read_ahead_hit(*top_->rootp, optional, 0) && optional != 0;           \
  } while (0)

#define GDR_TRACE_BIT(probes, bit, value) (probes).trace |= (value) ? (1u << (bit)) : 0u
#define GDR_SAMPLE_TRACE(probes)                                                                     \
  do {                                                                                               \
    (probes).trace = 0;                                                                              \
    GDR_TRACE_BIT(probes, 0, CORE(job_valid) && CORE(job_ready));                                    \
    GDR_TRACE_BIT(probes, 1, CORE(harq_req_valid));                                                  \
    GDR_TRACE_BIT(probes, 2, CORE(harq_req_valid) && CORE(harq_req_ready));                          \
    GDR_TRACE_BIT(probes, 3, CORE(dispatch_valid) && CORE(dispatch_ready));                          \
    GDR_TRACE_BIT(probes, 4, CORE(register_valid) && CORE(register_ready));                          \
    GDR_TRACE_BIT(probes, 5, CORE(pool_rd_req_valid) && CORE(pool_rd_req_ready));                    \
    GDR_TRACE_BIT(probes, 6, CORE(pool_rd_valid) && CORE(pool_rd_ready));                            \
    GDR_TRACE_BIT(probes, 7, CORE(pool_rd_valid) && CORE(pool_rd_ready) && CORE(pool_rd_last));      \
    GDR_TRACE_BIT(probes, 8, CORE(load_valid)[0]);                                                   \
    GDR_TRACE_BIT(probes, 9, CORE(load_valid)[1]);                                                   \
    GDR_TRACE_BIT(probes, 10, CORE(loaded_valid));                                                   \
    GDR_TRACE_BIT(probes, 11, CORE(wb_valid) && CORE(wb_ready));                                     \
    GDR_TRACE_BIT(probes, 12, CORE(wb_valid) && CORE(wb_ready) && (CORE(wb)[8] & 1u));               \
    GDR_TRACE_BIT(probes, 13, CORE(harq_done_valid) && CORE(harq_done_ready));                       \
    GDR_TRACE_BIT(probes, 14, CORE(hm_rd_req_valid_o) && CORE(hm_rd_req_ready_i));                   \
    GDR_TRACE_BIT(probes, 15, CORE(hm_wr_valid_o) && CORE(hm_wr_ready_i));                           \
    GDR_TRACE_BIT(probes, 16, CORE(dispatch_valid) && !CORE(dispatch_ready));                        \
    GDR_TRACE_BIT(probes, 17, CORE(wb_valid) && !CORE(wb_ready));                                    \
    GDR_TRACE_BIT(probes, 18, CORE(pf_data_valid) && !CORE(pf_data_ready));                          \
    GDR_TRACE_BIT(probes, 19, CORE(pf_hdr_valid) && !CORE(pf_hdr_ready));                            \
    GDR_TRACE_BIT(probes, 20, CORE(hm_rd_req_valid_o) && !CORE(hm_rd_req_ready_i));                  \
    GDR_TRACE_BIT(probes, 21, CORE(hm_wr_valid_o) && !CORE(hm_wr_ready_i));                          \
    GDR_TRACE_BIT(probes, 22, CORE(pool_rd_valid) && !CORE(pool_rd_ready));                          \
    GDR_TRACE_BIT(probes, 23, CORE(pf_data_valid) && CORE(pf_data_ready));                           \
    GDR_TRACE_BIT(probes, 24, CORE(pf_hdr_valid) && CORE(pf_hdr_ready));                             \
    GDR_TRACE_BIT(probes, 25, CORE(harq_rsp_valid));                                                 \
    GDR_TRACE_BIT(probes, 26, CORE(start_valid)[0] && CORE(start_ready)[0]);                         \
    GDR_TRACE_BIT(probes, 27, CORE(start_valid)[1] && CORE(start_ready)[1]);                         \
    GDR_TRACE_BIT(probes, 28, CORE(done_valid)[0]);                                                  \
    GDR_TRACE_BIT(probes, 29, CORE(done_valid)[1]);                                                  \
    GDR_TRACE_BIT(probes, 30, CORE(start_valid)[0] || CORE(start_valid)[1]);                         \
    (probes).trace_rd_jid = CORE(pool_rd_req_jid);                                                   \
    (probes).trace_loaded_jid = leading_jid(CORE(loaded_job), kEngJobBits);                          \
    (probes).trace_wb_jid = (CORE(wb)[8] >> 12) & 0x1ffu;                                            \
  } while (0)

namespace gdr_tb {

// Prints the core handshakes between two cycles: one line per run of a level
// (first and last cycle, length) and one per job event with its identity
class CoreTrace : public Agent {
 public:
  static constexpr int kLevels = 31;

  CoreTrace(Sim& sim, uint64_t first, uint64_t last) : sim_(sim), first_(first), last_(last) { sim.add(this); }

  void sample() override {
    const uint64_t cycle = sim_.cycle();
    if (sim_.in_reset() || cycle < first_ || cycle > last_) {
      return;
    }
    static const char* const kNames[kLevels] = {
        "job",          "harq_req_v",    "harq_req",   "dispatch", "register", "pool_rd_req", "pool_beat",
        "pool_last",    "load0",         "load1",      "loaded",   "wb_beat",  "wb_last",     "harq_done",
        "sram_rd",      "sram_wr",       "disp_wait",  "wb_stall", "pf_stall", "hdr_stall",   "sram_rd_stall",
        "sram_wr_stall", "pool_stall",   "pf_word",    "pf_hdr",   "harq_rsp", "start0",      "start1",
        "done0",        "done1",         "start_v"};
    const CoreProbes& probes = sim_.dut().probes;
    for (int bit = 0; bit < kLevels; bit++) {
      const bool on = (probes.trace >> bit) & 1u;
      if (on && !level_[bit]) {
        since_[bit] = cycle;
      }
      if (!on && level_[bit]) {
        std::printf("trace %8llu-%-8llu %-14s n=%llu\n", ull(since_[bit]), ull(cycle - 1), kNames[bit],
                    ull(cycle - since_[bit]));
      }
      level_[bit] = on;
    }
    if (probes.trace & (1u << 5)) {
      event(cycle, "pool_rd_req", probes.trace_rd_jid);
    }
    if (probes.trace & (1u << 10)) {
      event(cycle, "loaded", probes.trace_loaded_jid);
    }
    if (probes.harq_rsp) {
      std::printf("trace %8llu harq_rsp jid %x act %d\n", ull(cycle), probes.harq_jid, probes.harq_act);
    }
    if (probes.pf_hdr) {
      std::printf("trace %8llu pf_hdr jid %x mask %x\n", ull(cycle), probes.pf_hdr_jid, probes.pf_written);
    }
    if (probes.trace & (1u << 12)) {
      event(cycle, "wb_last", probes.trace_wb_jid);
    }
    for (int e = 0; e < 2; e++) {
      if (probes.start[e]) {
        event(cycle, e == 0 ? "start0" : "start1", probes.start_jid[e]);
      }
      if (probes.done[e]) {
        event(cycle, e == 0 ? "done0" : "done1", probes.done_jid[e]);
      }
    }
  }

 private:
  static unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

  static void event(uint64_t cycle, const char* name, uint32_t jid) {
    std::printf("trace %8llu %s jid %x\n", ull(cycle), name, jid);
  }

  Sim& sim_;
  uint64_t first_;
  uint64_t last_;
  bool level_[kLevels] = {};
  uint64_t since_[kLevels] = {};
};

}  // namespace gdr_tb
