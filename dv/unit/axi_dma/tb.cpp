#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "Vgdr_axi_dma_tb.h"
#include "gdr_ldpc.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

namespace {

constexpr int kBeatBytes = 32;
constexpr int kBoundary = 4096;
constexpr int kMaxBurst = 32;
constexpr int kOutstanding = 16;
constexpr int kLlrsPerBeat = 32;
constexpr int kIdDesc = 0;
constexpr int kIdLlr = 1;
constexpr int kIdOut = 0;
constexpr int kIdCpl = 1;
constexpr int kQueues = 16;
// bursts of other jobs already past the pick when a sparse job arrives: the fetch output
// register, two in the read engine's request queue, its splitter and its address register
constexpr int kSparsePasses = 5;

// address regions, far apart so reads never see a write
constexpr uint64_t kDescRegion = 0x0000001000000000ull;
constexpr uint64_t kLlrRegion = 0x0000002000000000ull;
constexpr uint64_t kOutRegion = 0x0000003000000000ull;
constexpr uint64_t kCplRegion = 0x0000004000000000ull;
constexpr uint64_t kRegionSpan = 0x0000000100000000ull;
// each llr job tag reads its own 256 KiB window, so an address names its job
constexpr int kLlrWindowShift = 18;

using Beat = std::array<uint8_t, kBeatBytes>;

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// initial memory contents, a function of the address
Beat pattern(uint64_t addr) {
  Beat b{};
  for (int w = 0; w < 4; ++w) {
    uint64_t x = mix((addr >> 5) * 4 + w);
    for (int i = 0; i < 8; ++i) b[w * 8 + i] = uint8_t(x >> (8 * i));
  }
  return b;
}

template <std::size_t N>
Beat get_beat(const VlWide<N>& v) {
  Beat b{};
  for (int i = 0; i < kBeatBytes; ++i) b[i] = uint8_t(v[i / 4] >> (8 * (i % 4)));
  return b;
}

template <std::size_t N>
void set_beat(VlWide<N>& v, const Beat& b) {
  for (int w = 0; w < 8; ++w) {
    v[w] = uint32_t(b[4 * w]) | (uint32_t(b[4 * w + 1]) << 8) | (uint32_t(b[4 * w + 2]) << 16) |
           (uint32_t(b[4 * w + 3]) << 24);
  }
}

template <std::size_t N>
uint32_t get_field(const VlWide<N>& v, int lsb, int width) {
  uint32_t r = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    r |= ((v[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return r;
}

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;
  void expect(bool ok, const char* what, uint64_t cycle, long long a = 0, long long b = 0) {
    ++checks;
    if (ok) return;
    if (mismatches < 30) {
      std::printf("mismatch at cycle %llu: %s (%lld, %lld)\n", (unsigned long long)cycle, what, a, b);
    }
    ++mismatches;
  }
};

class Memory {
 public:
  Beat read(uint64_t addr) const {
    auto it = beats_.find(addr);
    return it == beats_.end() ? pattern(addr) : it->second;
  }
  void write(uint64_t addr, const Beat& data, uint32_t strb) {
    Beat b = read(addr);
    for (int i = 0; i < kBeatBytes; ++i) {
      if ((strb >> i) & 1u) b[i] = data[i];
    }
    beats_[addr] = b;
  }
  const std::unordered_map<uint64_t, Beat>& beats() const { return beats_; }
  void assign(const Memory& other) { beats_ = other.beats_; }

 private:
  std::unordered_map<uint64_t, Beat> beats_;
};

struct Knobs {
  int latency = 0;
  int jitter = 0;
  double p_slave_ready = 0.6;  // arready, awready, wready
  double p_slave_valid = 0.7;  // rvalid, bvalid
  double p_consumer = 0.8;     // desc data and pool ready
  double p_desc = 0.05;
  double p_llr = 0.03;
  double p_out = 0.05;
  double p_cpl = 0.03;
  double p_beat_gap = 0.2;  // out beat and cpl data valid gaps
  bool big = true;          // occasional requests of up to 4096 beats
  bool errors = false;      // one 4 KiB page in 16 answers with an error
};

// slave side
struct ReadBurst {
  int id;
  uint64_t addr;
  int len;
  int beat = 0;
  uint64_t due;
};

struct WriteBurst {
  int id;
  uint64_t addr;
  int len;
  int beat = 0;
  long owner = -1;
  bool error = false;
};

struct Response {
  int id;
  long owner;
  bool error;
  uint64_t due;
};

// client side expectations
struct DescBeat {
  Beat data;
  bool last;
  bool error;
  uint32_t tag;
};

struct PoolBeat {
  std::array<int, kLlrsPerBeat> llrs;
  int count;
  bool last;
  bool error;
  uint32_t jid;
};

struct WriteBeat {
  uint64_t addr;
  Beat data;
  uint32_t strb;
  bool chunk_last;
  long owner;
};

struct OwnerState {
  int bursts = 0;
  bool error = false;
  bool closed = false;  // every beat has been written
};

struct CplReq {
  uint64_t addr;
  int beats;
  uint32_t tag;
};

struct CplData {
  Beat data;
  uint32_t strb;
  bool last;
};

struct OutBeat {
  uint64_t addr;
  Beat data;
  uint32_t keep;
  bool chunk_last;
};

struct ReqHold {
  bool valid = false;
  uint64_t addr = 0;
  int beats = 0;
  int llrs = 0;
  uint32_t tag = 0;
};

// an llr job from its request to its final pool beat
struct LlrJob {
  uint64_t next_addr = 0;
  int left = 0;  // beats not yet requested on AR
  bool sparse = false;
  int passes = 0;
  uint64_t accepted = 0;
  uint64_t finished = 0;
};

class Bench {
 public:
  Bench(Vgdr_axi_dma_tb* top, uint64_t seed) : top_(top), rng_(seed) {}

  Stats stats;

  void reset(int cycles) {
    // a falling edge, so the asynchronous reset acts before the first clock
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
    for (int i = 0; i < cycles; ++i) {
      drive_inputs(true);
      top_->eval();
      bool any_valid = top_->m_axi_arvalid_o || top_->m_axi_awvalid_o || top_->m_axi_wvalid_o ||
                       top_->desc_data_valid_o || top_->pool_wr_valid_o || top_->out_done_valid_o ||
                       top_->cpl_rsp_valid_o;
      bool any_ready = top_->m_axi_rready_o || top_->m_axi_bready_o || top_->desc_req_ready_o ||
                       top_->llr_req_ready_o || top_->out_ready_o || top_->cpl_req_ready_o ||
                       top_->cpl_data_ready_o;
      stats.expect(!any_valid, "no valid or event in reset", cycle_);
      stats.expect(!any_ready, "no transfer accepted in reset", cycle_);
      clock();
    }
    clear_state();
    top_->rst_ni = 1;
  }

  // traffic for a number of cycles, then let everything finish
  void run(int cycles, const Knobs& knobs) {
    knobs_ = knobs;
    generating_ = true;
    for (int i = 0; i < cycles; ++i) step();
  }

  void drain() {
    generating_ = false;
    uint64_t guard = 0;
    while (busy() && guard++ < 400000) step();
    stats.expect(!busy(), "traffic drains", cycle_, long(desc_expect_.size()), long(pool_pending_));
    check_memory();
  }

  // start requests on every client at once, in the first cycle after reset
  void post_reset_burst() {
    generating_ = true;
    new_desc(true);
    new_llr(true);
    new_chunk(true);
    new_cpl(true);
  }

  double llr_rate(int cycles) {
    Knobs k;
    k.latency = knobs_.latency;
    k.p_slave_ready = 1.0;
    k.p_slave_valid = 1.0;
    k.p_consumer = 1.0;
    k.p_desc = 0.0;
    k.p_llr = 1.0;
    k.p_out = 0.0;
    k.p_cpl = 0.0;
    k.big = false;
    knobs_ = k;
    force_big_llr_ = true;
    generating_ = true;
    for (int i = 0; i < 3000; ++i) step();
    uint64_t start = pool_beats_;
    for (int i = 0; i < cycles; ++i) step();
    double rate = double(pool_beats_ - start) / cycles;
    force_big_llr_ = false;
    drain();
    return rate;
  }

  double out_rate(int cycles) {
    Knobs k;
    k.latency = knobs_.latency;
    k.p_slave_ready = 1.0;
    k.p_slave_valid = 1.0;
    k.p_consumer = 1.0;
    k.p_desc = 0.0;
    k.p_llr = 0.0;
    k.p_out = 1.0;
    k.p_cpl = 0.0;
    k.p_beat_gap = 0.0;
    k.big = false;
    knobs_ = k;
    force_long_chunk_ = true;
    generating_ = true;
    for (int i = 0; i < 3000; ++i) step();
    uint64_t start = out_beats_;
    for (int i = 0; i < cycles; ++i) step();
    double rate = double(out_beats_ - start) / cycles;
    force_long_chunk_ = false;
    drain();
    return rate;
  }

  // completions beside a continuous output stream on a slow data channel, where output
  // bursts are always waiting for the address channel
  uint64_t completion_wait(int cycles) {
    Knobs k;
    k.latency = knobs_.latency;
    k.p_slave_ready = 0.4;
    k.p_desc = 0.0;
    k.p_llr = 0.0;
    k.p_out = 1.0;
    k.p_cpl = 0.01;
    k.p_beat_gap = 0.0;
    k.big = false;
    knobs_ = k;
    force_long_chunk_ = true;
    generating_ = true;
    max_cpl_wait_ = 0;
    for (int i = 0; i < cycles; ++i) step();
    force_long_chunk_ = false;
    drain();
    return max_cpl_wait_;
  }

  // cycles from the request of a sparse job to its final pool beat, posted a gap after a long
  // job of another queue, with every ready high
  uint64_t sparse_wait(int long_llrs, int sparse_llrs, int gap) {
    Knobs k;
    k.latency = knobs_.latency;
    k.jitter = knobs_.jitter;
    k.p_slave_ready = 1.0;
    k.p_slave_valid = 1.0;
    k.p_consumer = 1.0;
    k.p_desc = 0.0;
    k.p_llr = 0.0;
    k.p_out = 0.0;
    k.p_cpl = 0.0;
    k.big = false;
    knobs_ = k;
    generating_ = true;
    const uint32_t long_tag = (0u << 5) | 3u;
    const uint32_t sparse_tag = (1u << 5) | 4u;
    llr_finished_.clear();
    post_llr(long_tag, long_llrs, false);
    for (int i = 0; i < gap; ++i) step();
    while (llr_req_.valid) step();
    post_llr(sparse_tag, sparse_llrs, true);
    drain();
    auto it = llr_finished_.find(sparse_tag);
    stats.expect(it != llr_finished_.end() && llr_finished_.count(long_tag) != 0, "both jobs finished", cycle_);
    return it == llr_finished_.end() ? ~uint64_t(0) : it->second;
  }

  // One failing beat at the start of a descriptor request of four descriptors, and one in the
  // middle of an llr burst. Returns the descriptor and pool beats seen with the error flag.
  std::pair<uint64_t, uint64_t> single_beat_errors() {
    Knobs k;
    k.latency = knobs_.latency;
    k.jitter = knobs_.jitter;
    k.p_desc = 0.0;
    k.p_llr = 0.0;
    k.p_out = 0.0;
    k.p_cpl = 0.0;
    k.big = false;
    knobs_ = k;
    generating_ = true;
    uint64_t desc_before = desc_error_beats_;
    uint64_t pool_before = pool_error_beats_;

    const uint64_t desc_addr = kDescRegion + 0x5000;
    failing_beats_.insert(desc_addr);
    desc_req_ = ReqHold{true, desc_addr, 8, 0, (3u << 5) | 0u};
    drain();

    const uint32_t tag = (2u << 5) | 7u;
    post_llr(tag, 100 * kLlrsPerBeat, false);
    uint64_t llr_addr = llr_req_.addr & ~uint64_t(kBeatBytes - 1);
    failing_beats_.insert(llr_addr + 5 * kBeatBytes);
    drain();

    failing_beats_.clear();
    return {desc_error_beats_ - desc_before, pool_error_beats_ - pool_before};
  }

  uint64_t sparse_jobs() const { return sparse_jobs_; }
  int max_passes() const { return max_passes_; }

  void set_knobs(const Knobs& knobs) { knobs_ = knobs; }
  uint64_t cycle() const { return cycle_; }
  uint64_t error_beats() const { return error_beats_; }
  uint64_t error_responses() const { return error_responses_; }
  uint64_t done_events() const { return done_events_; }
  uint64_t rsp_events() const { return rsp_events_; }
  uint64_t interleaved() const { return interleaved_; }

 private:
  Vgdr_axi_dma_tb* top_;
  std::mt19937_64 rng_;
  Knobs knobs_;
  uint64_t cycle_ = 0;
  bool generating_ = false;
  bool force_big_llr_ = false;
  bool force_long_chunk_ = false;

  Memory mem_;
  Memory shadow_;
  // beats answered SLVERR whatever the error phase
  std::unordered_set<uint64_t> failing_beats_;

  // slave state
  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;  // address accepted, data not complete
  std::deque<Response> responses_;
  bool r_show_ = false;
  size_t r_index_ = 0;
  int last_rid_ = -1;
  bool b_show_ = false;
  size_t b_index_ = 0;
  int reads_out_ = 0;
  int writes_out_ = 0;
  bool ar_stall_ = false;
  uint64_t ar_prev_[3] = {};
  bool aw_stall_ = false;
  uint64_t aw_prev_[3] = {};
  bool w_stall_ = false;
  Beat w_prev_data_{};
  uint64_t w_prev_[2] = {};

  // clients
  ReqHold desc_req_;
  ReqHold llr_req_;
  std::deque<DescBeat> desc_expect_;
  std::unordered_map<uint32_t, std::deque<PoolBeat>> pool_expect_;
  uint64_t pool_pending_ = 0;
  std::unordered_map<uint32_t, LlrJob> llr_jobs_;
  std::deque<uint32_t> llr_order_[kQueues];
  std::unordered_map<uint32_t, uint64_t> llr_finished_;
  uint64_t sparse_jobs_ = 0;
  int max_passes_ = 0;
  std::deque<OutBeat> out_pending_;
  bool out_show_ = false;
  uint64_t out_cursor_ = kOutRegion;
  uint64_t cpl_cursor_ = kCplRegion;
  std::deque<WriteBeat> out_expect_;
  std::deque<WriteBeat> cpl_expect_;
  std::deque<CplReq> cpl_reqs_;
  std::deque<CplData> cpl_data_;
  std::deque<WriteBeat> cpl_offered_;
  bool cpl_data_show_ = false;
  std::deque<uint32_t> cpl_tags_;
  std::deque<uint64_t> cpl_born_;
  uint64_t max_cpl_wait_ = 0;
  std::unordered_map<long, OwnerState> chunks_;
  std::unordered_map<long, OwnerState> requests_;
  long next_chunk_ = 0;
  long done_chunk_ = 0;
  long next_request_ = 0;
  long done_request_ = 0;

  uint64_t pool_beats_ = 0;
  uint64_t out_beats_ = 0;
  uint64_t desc_error_beats_ = 0;
  uint64_t pool_error_beats_ = 0;
  uint64_t error_beats_ = 0;
  uint64_t error_responses_ = 0;
  uint64_t done_events_ = 0;
  uint64_t rsp_events_ = 0;
  uint64_t interleaved_ = 0;

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return uniform() < p; }

  bool in_error(uint64_t addr) const {
    return failing_beats_.count(addr) != 0 || (knobs_.errors && (mix(addr >> 12) & 15) == 0);
  }

  bool busy() const {
    return desc_req_.valid || llr_req_.valid || !desc_expect_.empty() || pool_pending_ != 0 ||
           !out_pending_.empty() || !out_expect_.empty() || !cpl_expect_.empty() || !cpl_reqs_.empty() ||
           !cpl_data_.empty() || !cpl_tags_.empty() || done_chunk_ != next_chunk_ || !reads_.empty() ||
           !writes_.empty() || !responses_.empty();
  }

  void clear_state() {
    reads_.clear();
    writes_.clear();
    responses_.clear();
    r_show_ = false;
    b_show_ = false;
    last_rid_ = -1;
    reads_out_ = 0;
    writes_out_ = 0;
    ar_stall_ = false;
    aw_stall_ = false;
    w_stall_ = false;
    desc_req_ = ReqHold{};
    llr_req_ = ReqHold{};
    desc_expect_.clear();
    pool_expect_.clear();
    pool_pending_ = 0;
    llr_jobs_.clear();
    for (auto& order : llr_order_) order.clear();
    out_pending_.clear();
    out_show_ = false;
    out_expect_.clear();
    cpl_expect_.clear();
    cpl_reqs_.clear();
    cpl_data_.clear();
    cpl_offered_.clear();
    cpl_data_show_ = false;
    cpl_tags_.clear();
    cpl_born_.clear();
    chunks_.clear();
    requests_.clear();
    done_chunk_ = next_chunk_;
    done_request_ = next_request_;
    // writes in flight may or may not have landed
    shadow_.assign(mem_);
  }

  uint64_t aligned_addr(uint64_t region) {
    uint64_t addr = region + (uint64_t(range(0, (1 << 24) - 1)) << 5);
    if (chance(0.4)) {
      // start just before a 4 KiB boundary
      addr = (addr & ~uint64_t(kBoundary - 1)) + kBoundary - kBeatBytes * uint64_t(range(1, 40));
    }
    return addr;
  }

  int request_beats() {
    if (knobs_.big && chance(0.02)) return range(1, 4096);
    if (chance(0.5)) return 2;
    return range(1, 80);
  }

  void new_desc(bool force) {
    if (desc_req_.valid || !(force || (generating_ && chance(knobs_.p_desc)))) return;
    desc_req_.valid = true;
    desc_req_.beats = request_beats();
    desc_req_.addr = aligned_addr(kDescRegion);
    desc_req_.tag = uint32_t(range(0, 511));
  }

  void new_llr(bool force) {
    if (llr_req_.valid || !(force || (generating_ && chance(knobs_.p_llr)))) return;
    int llrs;
    if (force_big_llr_) {
      llrs = 131064;
    } else if (knobs_.big && chance(0.02)) {
      llrs = range(1, 131064);
    } else if (chance(0.3)) {
      llrs = range(1, 64);
    } else {
      llrs = range(1, 4000);
    }
    // job tags are unique while in flight, as the pool forwards them
    uint32_t tag = uint32_t(range(0, 511));
    if (llr_jobs_.count(tag) != 0) return;
    post_llr(tag, llrs, chance(0.3));
  }

  void post_llr(uint32_t tag, int llrs, bool sparse) {
    int beats = (llrs + kLlrsPerBeat - 1) / kLlrsPerBeat;
    uint64_t offset = uint64_t(range(0, 4095)) << 5;
    if (chance(0.4)) {
      offset = uint64_t(kBoundary) * uint64_t(range(1, 31)) - kBeatBytes * uint64_t(range(1, 40));
    }
    llr_req_.valid = true;
    llr_req_.llrs = llrs;
    llr_req_.beats = beats;
    llr_req_.addr = kLlrRegion + (uint64_t(tag) << kLlrWindowShift) + offset + (sparse ? 1 : 0);
    llr_req_.tag = tag;
  }

  // AR order of llr bursts: address order, 1 KiB pieces, job order per queue, sparse first
  void on_llr_burst(uint64_t addr, int len) {
    uint32_t tag = uint32_t((addr - kLlrRegion) >> kLlrWindowShift);
    auto it = llr_jobs_.find(tag);
    if (addr < kLlrRegion || it == llr_jobs_.end() || it->second.left == 0) {
      stats.expect(false, "llr burst of a job in flight", cycle_, long(tag));
      return;
    }
    LlrJob& job = it->second;
    int room = kMaxBurst - int((addr >> 5) & (kMaxBurst - 1));
    stats.expect(addr == job.next_addr, "llr bursts in address order", cycle_, long(addr & 0x3ffff),
                 long(job.next_addr & 0x3ffff));
    stats.expect(len + 1 == std::min(job.left, room), "llr burst ends at the job end or a 1 KiB boundary",
                 cycle_, len + 1, std::min(job.left, room));
    std::deque<uint32_t>& order = llr_order_[tag >> 5];
    stats.expect(!order.empty() && order.front() == tag, "llr bursts of a queue in job order", cycle_, long(tag),
                 order.empty() ? -1 : long(order.front()));
    if (!job.sparse) {
      for (auto& head : llr_order_) {
        if (head.empty()) continue;
        LlrJob& other = llr_jobs_[head.front()];
        if (!other.sparse) continue;
        ++other.passes;
        max_passes_ = std::max(max_passes_, other.passes);
        stats.expect(other.passes <= kSparsePasses, "sparse job passed by at most five bursts", cycle_,
                     other.passes, kSparsePasses);
      }
    }
    job.next_addr += uint64_t(len + 1) * kBeatBytes;
    job.left -= len + 1;
    if (job.left <= 0 && !order.empty() && order.front() == tag) order.pop_front();
  }

  uint32_t random_keep(bool first, bool last) {
    int pick = range(0, 9);
    if (pick < 6) return 0xffffffffu;
    if (pick == 6 && first) return 0xffffffffu << range(0, 31);
    if (pick == 7 && last) return 0xffffffffu >> range(0, 31);
    if (pick == 8) return 0;
    return uint32_t(rng_());
  }

  void new_chunk(bool force) {
    if (!out_pending_.empty() || !(force || (generating_ && chance(knobs_.p_out)))) return;
    int beats = force_long_chunk_ ? 512 : (chance(0.1) ? range(33, 300) : range(1, 40));
    uint64_t addr = out_cursor_;
    if (force_long_chunk_) {
      addr = out_cursor_ + kBeatBytes;
    } else if (chance(0.3)) {
      // the first beat shares its address with the last beat of the chunk before
    } else if (chance(0.3)) {
      addr = (addr & ~uint64_t(kBoundary - 1)) + kBoundary - kBeatBytes * uint64_t(range(1, 4));
    } else {
      addr += kBeatBytes * uint64_t(range(1, 50));
    }
    for (int i = 0; i < beats; ++i) {
      OutBeat b;
      b.addr = addr;
      for (auto& byte : b.data) byte = uint8_t(rng_());
      b.keep = force_long_chunk_ ? 0xffffffffu : random_keep(i == 0, i == beats - 1);
      b.chunk_last = (i == beats - 1);
      out_pending_.push_back(b);
      out_cursor_ = addr;
      // an occasional jump inside a chunk breaks the burst
      addr += kBeatBytes * ((!force_long_chunk_ && chance(0.03)) ? uint64_t(range(2, 70)) : 1);
    }
    chunks_[next_chunk_] = OwnerState{};
    ++next_chunk_;
    if (out_cursor_ >= kOutRegion + kRegionSpan - (1 << 20)) out_cursor_ = kOutRegion;
  }

  void new_cpl(bool force) {
    if (cpl_reqs_.size() >= 2 || !(force || (generating_ && chance(knobs_.p_cpl)))) return;
    int beats = chance(0.8) ? 1 : range(2, 70);
    uint64_t addr = cpl_cursor_ + kBeatBytes * uint64_t(range(0, 3));
    if (chance(beats > 1 ? 0.6 : 0.2)) {
      addr = (addr & ~uint64_t(kBoundary - 1)) + kBoundary - kBeatBytes * uint64_t(range(1, 3));
    }
    cpl_cursor_ = addr + kBeatBytes * uint64_t(beats);
    if (cpl_cursor_ >= kCplRegion + kRegionSpan - (1 << 20)) cpl_cursor_ = kCplRegion;
    CplReq req{addr, beats, uint32_t(range(0, 511))};
    cpl_reqs_.push_back(req);
    cpl_tags_.push_back(req.tag);
    cpl_born_.push_back(cycle_);
    long owner = next_request_++;
    requests_[owner] = OwnerState{};
    for (int i = 0; i < beats; ++i) {
      CplData d;
      for (auto& byte : d.data) byte = uint8_t(rng_());
      d.strb = (beats == 1) ? (chance(0.5) ? 0x0000ffffu : 0xffff0000u) : uint32_t(rng_());
      d.last = (i == beats - 1);
      cpl_data_.push_back(d);
      WriteBeat wb{addr + uint64_t(kBeatBytes) * i, d.data, d.strb, d.last, owner};
      cpl_expect_.push_back(wb);
      cpl_offered_.push_back(wb);
    }
  }

  // pick the oldest due burst of a random id, or hold the beat on show
  void choose_read_beat() {
    if (r_show_) return;
    if (!chance(knobs_.p_slave_valid)) return;
    std::vector<size_t> heads;
    bool seen[16] = {};
    for (size_t i = 0; i < reads_.size(); ++i) {
      int id = reads_[i].id & 15;
      if (seen[id]) continue;
      seen[id] = true;
      if (reads_[i].due <= cycle_) heads.push_back(i);
    }
    if (heads.empty()) return;
    r_index_ = heads[size_t(range(0, int(heads.size()) - 1))];
    r_show_ = true;
  }

  void choose_response() {
    if (b_show_) return;
    if (!chance(knobs_.p_slave_valid)) return;
    std::vector<size_t> heads;
    bool seen[16] = {};
    for (size_t i = 0; i < responses_.size(); ++i) {
      int id = responses_[i].id & 15;
      if (seen[id]) continue;
      seen[id] = true;
      if (responses_[i].due <= cycle_) heads.push_back(i);
    }
    if (heads.empty()) return;
    b_index_ = heads[size_t(range(0, int(heads.size()) - 1))];
    b_show_ = true;
  }

  void drive_inputs(bool in_reset) {
    top_->clk_i = 0;
    if (in_reset) {
      top_->m_axi_arready_i = chance(0.5);
      top_->m_axi_awready_i = chance(0.5);
      top_->m_axi_wready_i = chance(0.5);
      top_->m_axi_rvalid_i = 0;
      top_->m_axi_bvalid_i = 0;
      top_->desc_req_valid_i = chance(0.5);
      top_->llr_req_valid_i = 0;
      top_->out_valid_i = 0;
      top_->cpl_req_valid_i = chance(0.5);
      top_->cpl_data_valid_i = chance(0.5);
      top_->desc_data_ready_i = 1;
      top_->pool_wr_ready_i = 1;
      return;
    }

    // slave
    top_->m_axi_arready_i = chance(knobs_.p_slave_ready);
    top_->m_axi_awready_i = chance(knobs_.p_slave_ready);
    top_->m_axi_wready_i = chance(knobs_.p_slave_ready);
    choose_read_beat();
    top_->m_axi_rvalid_i = r_show_;
    if (r_show_) {
      const ReadBurst& rb = reads_[r_index_];
      uint64_t addr = rb.addr + uint64_t(kBeatBytes) * rb.beat;
      Beat data = mem_.read(addr);
      set_beat(top_->m_axi_rdata_i, data);
      top_->m_axi_rid_i = rb.id;
      top_->m_axi_rlast_i = (rb.beat == rb.len);
      top_->m_axi_rresp_i = in_error(addr) ? (((addr >> 5) & 1) ? 3 : 2) : 0;
    } else {
      // idle channel carries junk
      for (int w = 0; w < 8; ++w) top_->m_axi_rdata_i[w] = uint32_t(rng_());
      top_->m_axi_rid_i = range(0, 1);
      top_->m_axi_rlast_i = chance(0.5);
      top_->m_axi_rresp_i = range(0, 3);
    }
    choose_response();
    top_->m_axi_bvalid_i = b_show_;
    if (b_show_) {
      const Response& r = responses_[b_index_];
      top_->m_axi_bid_i = r.id;
      top_->m_axi_bresp_i = r.error ? 2 : 0;
    } else {
      top_->m_axi_bid_i = range(0, 1);
      top_->m_axi_bresp_i = range(0, 3);
    }

    // clients
    new_desc(false);
    top_->desc_req_valid_i = desc_req_.valid;
    top_->desc_req_addr_i = desc_req_.addr;
    top_->desc_req_beats_i = desc_req_.beats;
    top_->desc_req_tag_i = desc_req_.tag;
    top_->desc_data_ready_i = chance(knobs_.p_consumer);

    new_llr(false);
    top_->llr_req_valid_i = llr_req_.valid;
    top_->llr_req_addr_i = llr_req_.addr;
    top_->llr_req_beats_i = llr_req_.beats;
    top_->llr_req_llrs_i = llr_req_.llrs;
    top_->llr_req_tag_i = llr_req_.tag;
    top_->pool_wr_ready_i = chance(knobs_.p_consumer);

    new_chunk(false);
    if (!out_show_ && !out_pending_.empty() && !chance(knobs_.p_beat_gap)) out_show_ = true;
    top_->out_valid_i = out_show_;
    if (out_show_) {
      const OutBeat& b = out_pending_.front();
      set_beat(top_->out_data_i, b.data);
      top_->out_keep_i = b.keep;
      top_->out_addr_i = b.addr;
      top_->out_chunk_last_i = b.chunk_last;
    }

    new_cpl(false);
    top_->cpl_req_valid_i = !cpl_reqs_.empty();
    if (!cpl_reqs_.empty()) {
      top_->cpl_req_addr_i = cpl_reqs_.front().addr;
      top_->cpl_req_beats_i = cpl_reqs_.front().beats;
      top_->cpl_req_tag_i = cpl_reqs_.front().tag;
    }
    if (!cpl_data_show_ && !cpl_data_.empty() && !chance(knobs_.p_beat_gap)) cpl_data_show_ = true;
    top_->cpl_data_valid_i = cpl_data_show_;
    if (cpl_data_show_) {
      set_beat(top_->cpl_data_i, cpl_data_.front().data);
      top_->cpl_strb_i = cpl_data_.front().strb;
      top_->cpl_last_i = cpl_data_.front().last;
    }
  }

  void clock() {
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    top_->clk_i = 0;
    top_->eval();
  }

  void check_address(const char* ch, uint64_t addr, int len, int size, int burst, int lock, int cache, int prot,
                     int qos, int id) {
    char what[96];
    std::snprintf(what, sizeof what, "%s len at most 31", ch);
    stats.expect(len < kMaxBurst, what, cycle_, len);
    std::snprintf(what, sizeof what, "%s within one 4 KiB page", ch);
    stats.expect((addr & (kBoundary - 1)) + uint64_t(len + 1) * kBeatBytes <= kBoundary, what, cycle_,
                 long(addr & 0xfff), len);
    std::snprintf(what, sizeof what, "%s aligned to the beat", ch);
    stats.expect((addr & (kBeatBytes - 1)) == 0, what, cycle_, long(addr & 31));
    std::snprintf(what, sizeof what, "%s size 32 bytes, incr", ch);
    stats.expect(size == 5 && burst == 1, what, cycle_, size, burst);
    std::snprintf(what, sizeof what, "%s lock, cache, prot, qos zero", ch);
    stats.expect(lock == 0 && cache == 0 && prot == 0 && qos == 0, what, cycle_);
    std::snprintf(what, sizeof what, "%s id of a known client", ch);
    stats.expect(id == 0 || id == 1, what, cycle_, id);
  }

  void step() {
    drive_inputs(false);
    top_->eval();

    // sample before the edge
    bool ar = top_->m_axi_arvalid_o && top_->m_axi_arready_i;
    bool r = top_->m_axi_rvalid_i && top_->m_axi_rready_o;
    bool aw = top_->m_axi_awvalid_o && top_->m_axi_awready_i;
    bool w = top_->m_axi_wvalid_o && top_->m_axi_wready_i;
    bool b = top_->m_axi_bvalid_i && top_->m_axi_bready_o;
    bool desc_req = top_->desc_req_valid_i && top_->desc_req_ready_o;
    bool desc_data = top_->desc_data_valid_o && top_->desc_data_ready_i;
    bool llr_req = top_->llr_req_valid_i && top_->llr_req_ready_o;
    bool pool = top_->pool_wr_valid_o && top_->pool_wr_ready_i;
    bool out = top_->out_valid_i && top_->out_ready_o;
    bool cpl_req = top_->cpl_req_valid_i && top_->cpl_req_ready_o;
    bool cpl_data = top_->cpl_data_valid_i && top_->cpl_data_ready_o;
    bool done = top_->out_done_valid_o;
    bool done_error = top_->out_done_error_o;
    bool rsp = top_->cpl_rsp_valid_o;
    bool rsp_error = top_->cpl_rsp_error_o;
    uint32_t rsp_tag = top_->cpl_rsp_tag_o;

    // address and data stability while stalled
    uint64_t ar_now[3] = {top_->m_axi_araddr_o, top_->m_axi_arlen_o, top_->m_axi_arid_o};
    if (ar_stall_) {
      stats.expect(top_->m_axi_arvalid_o && std::equal(ar_now, ar_now + 3, ar_prev_), "ar held while stalled",
                   cycle_);
    }
    ar_stall_ = top_->m_axi_arvalid_o && !top_->m_axi_arready_i;
    std::copy(ar_now, ar_now + 3, ar_prev_);
    uint64_t aw_now[3] = {top_->m_axi_awaddr_o, top_->m_axi_awlen_o, top_->m_axi_awid_o};
    if (aw_stall_) {
      stats.expect(top_->m_axi_awvalid_o && std::equal(aw_now, aw_now + 3, aw_prev_), "aw held while stalled",
                   cycle_);
    }
    aw_stall_ = top_->m_axi_awvalid_o && !top_->m_axi_awready_i;
    std::copy(aw_now, aw_now + 3, aw_prev_);
    Beat w_data = get_beat(top_->m_axi_wdata_o);
    uint64_t w_now[2] = {top_->m_axi_wstrb_o, top_->m_axi_wlast_o};
    if (w_stall_) {
      stats.expect(top_->m_axi_wvalid_o && w_data == w_prev_data_ && std::equal(w_now, w_now + 2, w_prev_),
                   "w held while stalled", cycle_);
    }
    w_stall_ = top_->m_axi_wvalid_o && !top_->m_axi_wready_i;
    w_prev_data_ = w_data;
    std::copy(w_now, w_now + 2, w_prev_);

    // payloads seen at the edge
    ReadBurst ar_burst{int(top_->m_axi_arid_o), top_->m_axi_araddr_o, int(top_->m_axi_arlen_o), 0, 0};
    if (ar) {
      check_address("ar", ar_burst.addr, ar_burst.len, top_->m_axi_arsize_o, top_->m_axi_arburst_o,
                    top_->m_axi_arlock_o, top_->m_axi_arcache_o, top_->m_axi_arprot_o, top_->m_axi_arqos_o,
                    ar_burst.id);
    }
    WriteBurst aw_burst{int(top_->m_axi_awid_o), top_->m_axi_awaddr_o, int(top_->m_axi_awlen_o)};
    if (aw) {
      check_address("aw", aw_burst.addr, aw_burst.len, top_->m_axi_awsize_o, top_->m_axi_awburst_o,
                    top_->m_axi_awlock_o, top_->m_axi_awcache_o, top_->m_axi_awprot_o, top_->m_axi_awqos_o,
                    aw_burst.id);
    }
    uint32_t w_strb = top_->m_axi_wstrb_o;
    bool w_last = top_->m_axi_wlast_o;
    DescBeat desc_seen{get_beat(top_->desc_data_o), bool(top_->desc_data_last_o), bool(top_->desc_data_error_o),
                       top_->desc_data_tag_o};
    PoolBeat pool_seen{};
    for (int i = 0; i < kLlrsPerBeat; ++i) {
      int v = int(get_field(top_->pool_wr_data_o, 6 * i, 6));
      pool_seen.llrs[i] = v >= 32 ? v - 64 : v;
    }
    pool_seen.count = top_->pool_wr_count_o;
    pool_seen.last = top_->pool_wr_last_o;
    pool_seen.error = top_->pool_wr_error_o;
    pool_seen.jid = top_->pool_wr_jid_o;
    uint32_t pool_gen = top_->pool_wr_gen_o;

    clock();

    // events first: they come from responses before this edge
    if (done) on_done(done_error);
    if (rsp) on_rsp(rsp_error, rsp_tag);

    if (ar) {
      ar_burst.due = cycle_ + uint64_t(knobs_.latency) + uint64_t(knobs_.jitter ? range(0, knobs_.jitter) : 0);
      reads_.push_back(ar_burst);
      if (ar_burst.id == kIdLlr) on_llr_burst(ar_burst.addr, ar_burst.len);
      ++reads_out_;
      stats.expect(reads_out_ <= kOutstanding, "reads outstanding at most 16", cycle_, reads_out_);
    }
    if (r) on_read_beat();
    if (aw) {
      writes_.push_back(aw_burst);
      ++writes_out_;
      stats.expect(writes_out_ <= kOutstanding, "writes outstanding at most 16", cycle_, writes_out_);
    }
    if (w) on_write_beat(w_data, w_strb, w_last);
    if (b) on_response();

    if (desc_req) {
      // the descriptor client sees the response of each beat
      uint64_t addr = desc_req_.addr;
      for (int i = 0; i < desc_req_.beats; ++i, addr += kBeatBytes) {
        desc_expect_.push_back(DescBeat{pattern(addr), i == desc_req_.beats - 1, in_error(addr), desc_req_.tag});
      }
      desc_req_.valid = false;
    }
    if (desc_data) {
      if (desc_expect_.empty()) {
        stats.expect(false, "descriptor data expected", cycle_);
      } else {
        const DescBeat& e = desc_expect_.front();
        stats.expect(desc_seen.data == e.data, "descriptor data", cycle_);
        stats.expect(desc_seen.last == e.last, "descriptor last", cycle_, desc_seen.last, e.last);
        stats.expect(desc_seen.error == e.error, "descriptor error", cycle_, desc_seen.error, e.error);
        desc_error_beats_ += desc_seen.error;
        stats.expect(desc_seen.tag == e.tag, "descriptor tag", cycle_, desc_seen.tag, e.tag);
        if (e.error) ++error_beats_;
        desc_expect_.pop_front();
      }
    }
    if (llr_req) {
      uint64_t addr = llr_req_.addr & ~uint64_t(kBeatBytes - 1);
      bool sparse = (llr_req_.addr & 1) != 0;
      LlrJob& job = llr_jobs_[llr_req_.tag];
      job = LlrJob{};
      job.next_addr = addr;
      job.left = llr_req_.beats;
      job.sparse = sparse;
      job.accepted = cycle_;
      llr_order_[llr_req_.tag >> 5].push_back(llr_req_.tag);
      sparse_jobs_ += sparse;
      bool error = false;
      for (int i = 0; i < llr_req_.beats; ++i, addr += kBeatBytes) {
        error = error || in_error(addr);
        PoolBeat e{};
        Beat raw = pattern(addr);
        for (int k = 0; k < kLlrsPerBeat; ++k) e.llrs[k] = gdr::sat6(int(int8_t(raw[k])));
        bool last = (i == llr_req_.beats - 1);
        e.count = last ? llr_req_.llrs - kLlrsPerBeat * i : kLlrsPerBeat;
        e.last = last;
        e.error = error;
        e.jid = llr_req_.tag;
        pool_expect_[llr_req_.tag].push_back(e);
        ++pool_pending_;
      }
      llr_req_.valid = false;
    }
    if (pool) {
      ++pool_beats_;
      stats.expect(pool_gen == 0, "pool generation zero", cycle_, pool_gen);
      auto expect = pool_expect_.find(pool_seen.jid);
      if (expect == pool_expect_.end() || expect->second.empty()) {
        stats.expect(false, "pool beat of a job in flight", cycle_, long(pool_seen.jid));
      } else {
        const PoolBeat& e = expect->second.front();
        stats.expect(pool_seen.llrs == e.llrs, "saturated llrs", cycle_);
        stats.expect(pool_seen.count == e.count, "pool count", cycle_, pool_seen.count, e.count);
        stats.expect(pool_seen.last == e.last, "pool last", cycle_, pool_seen.last, e.last);
        stats.expect(pool_seen.error == e.error, "pool error", cycle_, pool_seen.error, e.error);
        pool_error_beats_ += pool_seen.error;
        stats.expect(pool_seen.jid == e.jid, "pool jid", cycle_, pool_seen.jid, e.jid);
        if (e.last) {
          auto job = llr_jobs_.find(pool_seen.jid);
          if (job != llr_jobs_.end()) {
            stats.expect(job->second.left == 0, "final pool beat after every burst", cycle_, job->second.left);
            llr_finished_[pool_seen.jid] = cycle_ - job->second.accepted;
            llr_jobs_.erase(job);
          }
        }
        expect->second.pop_front();
        --pool_pending_;
        if (expect->second.empty()) pool_expect_.erase(expect);
      }
    }
    if (out) {
      const OutBeat& ob = out_pending_.front();
      out_expect_.push_back(WriteBeat{ob.addr, ob.data, ob.keep, ob.chunk_last, next_chunk_ - 1});
      shadow_.write(ob.addr, ob.data, ob.keep);
      out_pending_.pop_front();
      out_show_ = false;
      ++out_beats_;
    }
    if (cpl_req) cpl_reqs_.pop_front();
    if (cpl_data) {
      const WriteBeat& offered = cpl_offered_.front();
      shadow_.write(offered.addr, offered.data, offered.strb);
      cpl_offered_.pop_front();
      cpl_data_.pop_front();
      cpl_data_show_ = false;
    }
  }

  void on_read_beat() {
    if (!r_show_ || r_index_ >= reads_.size()) {
      stats.expect(false, "read beat from the model", cycle_);
      return;
    }
    ReadBurst& rb = reads_[r_index_];
    if (last_rid_ >= 0 && last_rid_ != rb.id && rb.beat != 0) ++interleaved_;
    last_rid_ = rb.id;
    r_show_ = false;
    if (rb.beat == rb.len) {
      reads_.erase(reads_.begin() + long(r_index_));
      --reads_out_;
    } else {
      ++rb.beat;
    }
  }

  void on_write_beat(const Beat& data, uint32_t strb, bool last) {
    WriteBurst* wb = nullptr;
    for (auto& x : writes_) {
      if (x.beat <= x.len) {
        wb = &x;
        break;
      }
    }
    if (wb == nullptr) {
      stats.expect(false, "w beat only behind its address", cycle_);
      return;
    }
    uint64_t addr = wb->addr + uint64_t(kBeatBytes) * wb->beat;
    stats.expect(last == (wb->beat == wb->len), "wlast on the final beat of the burst", cycle_, last, wb->len);
    mem_.write(addr, data, strb);
    wb->error = wb->error || in_error(addr);

    std::deque<WriteBeat>& expect = (wb->id == kIdCpl) ? cpl_expect_ : out_expect_;
    if (expect.empty()) {
      stats.expect(false, "write beat expected on this id", cycle_, wb->id);
    } else {
      const WriteBeat& e = expect.front();
      stats.expect(addr == e.addr, "write beat address", cycle_, long(addr - kOutRegion), long(e.addr - kOutRegion));
      stats.expect(data == e.data, "write beat data", cycle_);
      stats.expect(strb == e.strb, "write strobes", cycle_, strb, e.strb);
      if (wb->beat == 0) wb->owner = e.owner;
      stats.expect(wb->owner == e.owner, "one owner per burst", cycle_, wb->owner, e.owner);
      // bursts break at the end of a chunk or request
      if (e.chunk_last) stats.expect(last, "chunk end closes the burst", cycle_);
      auto& owners = (wb->id == kIdCpl) ? requests_ : chunks_;
      if (e.chunk_last) owners[e.owner].closed = true;
      expect.pop_front();
    }
    ++wb->beat;
    if (wb->beat > wb->len) {
      auto& owners = (wb->id == kIdCpl) ? requests_ : chunks_;
      ++owners[wb->owner].bursts;
      uint64_t due = cycle_ + uint64_t(knobs_.latency) + uint64_t(knobs_.jitter ? range(0, knobs_.jitter) : 0);
      responses_.push_back(Response{wb->id, wb->owner, wb->error, due});
      writes_.erase(std::find_if(writes_.begin(), writes_.end(), [&](const WriteBurst& x) { return &x == wb; }));
    }
  }

  void on_response() {
    if (!b_show_ || b_index_ >= responses_.size()) {
      stats.expect(false, "response from the model", cycle_);
      return;
    }
    Response r = responses_[b_index_];
    responses_.erase(responses_.begin() + long(b_index_));
    b_show_ = false;
    --writes_out_;
    auto& owners = (r.id == kIdCpl) ? requests_ : chunks_;
    OwnerState& o = owners[r.owner];
    --o.bursts;
    o.error = o.error || r.error;
    if (r.error) ++error_responses_;
  }

  void on_done(bool error) {
    ++done_events_;
    if (done_chunk_ >= next_chunk_) {
      stats.expect(false, "out_done for a chunk in flight", cycle_);
      return;
    }
    OwnerState& o = chunks_[done_chunk_];
    stats.expect(o.closed && o.bursts == 0, "out_done after every response of the chunk", cycle_, o.closed,
                 o.bursts);
    stats.expect(error == o.error, "out_done error", cycle_, error, o.error);
    chunks_.erase(done_chunk_);
    ++done_chunk_;
  }

  void on_rsp(bool error, uint32_t tag) {
    ++rsp_events_;
    if (done_request_ >= next_request_ || cpl_tags_.empty()) {
      stats.expect(false, "completion response for a request in flight", cycle_);
      return;
    }
    OwnerState& o = requests_[done_request_];
    stats.expect(o.closed && o.bursts == 0, "completion response after every burst response", cycle_, o.closed,
                 o.bursts);
    stats.expect(error == o.error, "completion response error", cycle_, error, o.error);
    stats.expect(tag == cpl_tags_.front(), "completion response tag", cycle_, tag, cpl_tags_.front());
    cpl_tags_.pop_front();
    max_cpl_wait_ = std::max(max_cpl_wait_, cycle_ - cpl_born_.front());
    cpl_born_.pop_front();
    requests_.erase(done_request_);
    ++done_request_;
  }

  // every byte the output and completion clients wrote, against the shadow copy
  void check_memory() {
    uint64_t differ = 0;
    for (const auto& kv : mem_.beats()) {
      if (shadow_.read(kv.first) != kv.second) ++differ;
    }
    for (const auto& kv : shadow_.beats()) {
      if (mem_.read(kv.first) != kv.second) ++differ;
    }
    stats.expect(differ == 0, "memory matches the written beats byte by byte", cycle_, long(differ));
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int latency = 0;
  uint64_t seed = 1;
  const char* arg = Verilated::commandArgsPlusMatch("latency=");
  if (arg && *arg) latency = std::atoi(std::strchr(arg, '=') + 1);
  arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::strtoull(std::strchr(arg, '=') + 1, nullptr, 0);

  auto top = std::make_unique<Vgdr_axi_dma_tb>();
  top->clk_i = 0;
  top->rst_ni = 0;
  top->eval();
  Bench bench(top.get(), seed * 1000003ull + uint64_t(latency));

  Knobs base;
  base.latency = latency;
  base.jitter = latency / 8;
  bench.set_knobs(base);
  bench.reset(8);

  // mixed traffic with backpressure on every channel
  bench.run(40000, base);
  bench.drain();

  // busy clients, slow slave
  Knobs busy = base;
  busy.p_slave_ready = 0.35;
  busy.p_slave_valid = 0.5;
  busy.p_consumer = 0.5;
  busy.p_desc = 0.2;
  busy.p_llr = 0.1;
  busy.p_out = 0.2;
  busy.p_cpl = 0.2;
  bench.run(40000, busy);
  bench.drain();

  // error responses on some pages of every region
  Knobs errors = base;
  errors.p_desc = 0.1;
  errors.p_llr = 0.05;
  errors.p_out = 0.1;
  errors.p_cpl = 0.1;
  errors.errors = true;
  bench.run(40000, errors);
  bench.drain();

  // a failing beat marks its own descriptor beat only, and an llr job from that beat to its end
  auto single = bench.single_beat_errors();
  bench.stats.expect(single.first == 1, "one descriptor beat flagged for one failing beat", bench.cycle(),
                     long(single.first));
  bench.stats.expect(single.second == 95, "llr job flagged from its failing beat to its end", bench.cycle(),
                     long(single.second));

  // reset with traffic in flight, then requests from the first cycle after it
  for (int round = 0; round < 3; ++round) {
    bench.run(3000 + 1500 * round, busy);
    bench.reset(3 + round);
    bench.post_reset_burst();
    bench.run(20000, base);
    bench.drain();
  }

  double llr = bench.llr_rate(20000);

  // a sparse job of 660 beats a while after a job of 4,096 beats of another queue
  const int sparse_llrs = 21120;
  uint64_t sparse = bench.sparse_wait(131064, sparse_llrs, 600);
  uint64_t sparse_bound = uint64_t(latency + base.jitter) + uint64_t(kOutstanding + kSparsePasses) * kMaxBurst +
                          uint64_t(sparse_llrs / kLlrsPerBeat) + 64;
  bench.stats.expect(sparse <= sparse_bound, "sparse job not held behind the long job", bench.cycle(), long(sparse),
                     long(sparse_bound));
  double out = bench.out_rate(20000);
  uint64_t wait = bench.completion_wait(20000);
  uint64_t wait_bound = 4 * uint64_t(latency) + 2000;
  bench.stats.expect(wait < wait_bound, "completions are not starved by output", bench.cycle(), long(wait),
                     long(wait_bound));
  std::printf("unit-axi_dma: latency %d: %.3f llr beats and %.3f output beats per cycle, "
              "completion wait at most %llu cycles beside output\n",
              latency, llr, out, (unsigned long long)wait);
  std::printf("unit-axi_dma: sparse job of 660 beats done %llu cycles after its request (bound %llu), "
              "%llu sparse jobs passed by at most %d bursts\n",
              (unsigned long long)sparse, (unsigned long long)sparse_bound, (unsigned long long)bench.sparse_jobs(),
              bench.max_passes());
  std::printf("unit-axi_dma: %llu error beats, %llu error responses, %llu chunks, %llu completions\n",
              (unsigned long long)bench.error_beats(), (unsigned long long)bench.error_responses(),
              (unsigned long long)bench.done_events(), (unsigned long long)bench.rsp_events());
  // 16 bursts of 32 beats in flight cover a round trip of 512 cycles
  double round_trip = latency + base.jitter + 64.0;
  double floor = 0.9 * std::min(1.0, kOutstanding * kMaxBurst / round_trip);
  bench.stats.expect(llr > floor, "llr fetch keeps up with the slave latency", bench.cycle(), long(llr * 1000),
                     long(floor * 1000));
  bench.stats.expect(out > floor, "output writes keep up with the slave latency", bench.cycle(), long(out * 1000),
                     long(floor * 1000));

  // the run must have seen what it claims to test
  bench.stats.expect(bench.error_beats() > 0, "error beats were returned", bench.cycle());
  bench.stats.expect(bench.error_responses() > 0, "error responses were returned", bench.cycle());
  bench.stats.expect(bench.done_events() > 100, "chunks completed", bench.cycle(), long(bench.done_events()));
  bench.stats.expect(bench.rsp_events() > 100, "completions answered", bench.cycle(), long(bench.rsp_events()));
  bench.stats.expect(bench.interleaved() > 0, "read data interleaved across ids", bench.cycle());
  bench.stats.expect(bench.sparse_jobs() > 100, "sparse llr jobs requested", bench.cycle(), long(bench.sparse_jobs()));

  top->final();
  gdr_write_coverage(top->contextp());
  std::printf("unit-axi_dma: %llu checks, %llu mismatches\n", (unsigned long long)bench.stats.checks,
              (unsigned long long)bench.stats.mismatches);
  return (bench.stats.mismatches == 0 && bench.stats.checks > 0) ? 0 : 1;
}
