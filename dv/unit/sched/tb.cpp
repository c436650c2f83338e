#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vgdr_sched_tb.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

#ifndef TB_INLINE
#error "TB_INLINE must match the verilated INLINE parameter"
#endif

namespace {

constexpr int kQueues = 16;
constexpr int kSlots = 32;
constexpr int kEngines = 2;
constexpr int kBanks = 3;
constexpr int kOutSlots = 32;
constexpr int kScaleMax = 7;

int msb_of(long value) {
  int position = 0;
  for (int b = 0; b < 20; ++b)
    if (value >> b & 1) position = b;
  return position;
}

// the scale a finished decode teaches its queue
int scale_from(long estimate, long cycles) {
  int gap = msb_of(estimate) - msb_of(cycles);
  return std::clamp(gap, 0, kScaleMax);
}

enum Status {
  kOk = 0,
  kErrE = 4,
  kErrHarqGeom = 9,
  kErrLlrCount = 10,
  kErrPool = 11,
  kErrLlrBus = 13,
  kFlushed = 16,
};

enum class Llr { kGood, kWrongCount, kError, kNever };

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;

  void expect(bool ok, uint64_t cycle, const char* what, long a = 0, long b = 0) {
    ++checks;
    if (ok) return;
    if (mismatches < 20) std::printf("mismatch at cycle %llu: %s (%ld, %ld)\n", (unsigned long long)cycle, what, a, b);
    ++mismatches;
  }
};

struct JobSpec {
  int queue = 0;
  int seq = 0;
  uint32_t tag = 0;
  int status = kOk;
  int e = 1000;
  int estimate = 1000;
  int fe_estimate = 100;
  int actual = 800;
  Llr llr = Llr::kGood;
  bool geom = false;
  int llr_delay = 0;
  int cb_index = 0;  // block of its transport block
  uint64_t not_before = 0;  // earliest cycle the parser presents the job
  int skip = 0;  // ring slots dropped by flushes ahead of this job
  int jid() const { return queue * kSlots + ((seq + skip) % kSlots); }
  int beats() const { return (e + 31) / 32; }
};

enum class Bank { kFree, kResv, kLoaded, kDecode, kReadout };

struct Record {
  int jid;
  uint32_t tag;
  int status;
  int engine;
  int bank;
  int slot;
};

// abstract deficit round robin, written from the scheduling chapter
struct DwrrReference {
  long engine[kQueues] = {};
  long fe[kQueues] = {};
  int last = kQueues - 1;

  // returns the queue served next among those with a job, charging it
  int next(const std::vector<bool>& eligible, const int weight[kQueues], long quantum, long fe_quantum,
           const std::vector<JobSpec*>& head) {
    for (int guard = 0; guard < 100000; ++guard) {
      // the entitled queue with the largest engine deficit per credit, round robin on ties
      int best = -1;
      for (int step = 1; step <= kQueues; ++step) {
        int q = (last + step) % kQueues;
        if (!eligible[q] || engine[q] < 0 || fe[q] < 0) continue;
        if (best < 0 || engine[q] * std::max(1, weight[best]) > engine[best] * std::max(1, weight[q])) best = q;
      }
      if (best >= 0) {
        last = best;
        engine[best] -= head[best]->actual;
        fe[best] -= head[best]->fe_estimate;
        return best;
      }
      // a round credits every queue, waiting or not
      for (int q = 0; q < kQueues; ++q) {
        long w = std::max(1, weight[q]);
        engine[q] = std::min(0L, engine[q]) + w * quantum;
        fe[q] = std::min(0L, fe[q]) + w * fe_quantum;
      }
    }
    return -1;
  }
};

class Bench {
 public:
  Bench(uint32_t seed, VerilatedContext* context) : rng_(seed), context_(context), dut_(new Vgdr_sched_tb{context}) {
    for (int q = 0; q < kQueues; ++q) {
      weight[q] = 1;
      enable[q] = true;
      slot_limit[q] = 8;
      share[q] = 32;
    }
  }

  ~Bench() { dut_->final(); gdr_write_coverage(dut_->contextp()); }

  Stats stats;
  int weight[kQueues];
  bool enable[kQueues];
  int slot_limit[kQueues];
  int share[kQueues];
  long quantum = 1024;
  long fe_quantum = 1024;
  uint32_t flush_mask = 0;
  int ready_percent = 80;
  int decode_divisor = 8;
  bool paired_done = false;  // a finished decode waits for the other engine so both end in one cycle
  bool model_checks = false;
  bool parser_fill = false;  // start choice, sparse mark and engine choice against the rules
  uint64_t model_starts = 0;
  uint64_t model_engines = 0;
  std::map<int, uint64_t> done_at;
  std::vector<uint64_t> light_waits;  // load to start of jobs of queues other than 0

  int loaded_banks(int q) const {
    int count = 0;
    for (int e = 0; e < kEngines; ++e)
      for (int b = 0; b < kBanks; ++b) count += bank_[e][b] == Bank::kLoaded && bank_owner_[e][b] == q;
    return count;
  }
  int stored(int q) const { return int(next_submit[q]) - int(registered[q].size()); }

  void flush(uint32_t mask) {
    flush_mask = mask;
    flush_expected = true;
    flush_cycle_ = cycle_;
  }

  // the flush of queue q ends having dropped descriptors that were never parsed, so the jobs
  // added from now on sit that many ring slots further on
  void end_flush(int q, int dropped) {
    flush_mask &= ~(1u << q);
    flush_expected = flush_mask != 0;
    slot_skip_[q] += dropped;
    fetched_[q] = jobs[q].size();
  }

  std::vector<JobSpec> jobs[kQueues];
  size_t next_submit[kQueues] = {};
  std::vector<Record> registered[kQueues];
  std::vector<int> dispatch_order;
  std::vector<int> start_order[kEngines];
  std::map<int, uint64_t> started_at;
  std::map<int, uint64_t> loaded_at_;
  uint64_t engine_cycles[kQueues] = {};
  uint64_t fe_cycles[kQueues] = {};

  std::mt19937& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }

  int percent() { return std::uniform_int_distribution<int>(0, 99)(rng_); }

  void reset() {
    dut_->rst_ni = 0;
    for (int i = 0; i < 5; ++i) step();
    dut_->rst_ni = 1;
  }

  void add_job(JobSpec spec) {
    spec.seq = int(jobs[spec.queue].size());
    spec.skip = slot_skip_[spec.queue];
    spec.tag = uint32_t(spec.queue << 24 | spec.seq);
    jobs[spec.queue].push_back(spec);
  }

  JobSpec& job_of(uint32_t tag) { return jobs[tag >> 24][tag & 0xffffff]; }

  size_t completed(int q) const { return registered[q].size(); }

  bool all_registered() const {
    for (int q = 0; q < kQueues; ++q)
      if (registered[q].size() != jobs[q].size()) return false;
    return true;
  }

  void run_until_done(uint64_t max_cycles) {
    uint64_t stop = cycle_ + max_cycles;
    while (!all_registered() && cycle_ < stop) step();
    stats.expect(all_registered(), cycle_, "every job registered");
    // the engines and output slots drain so the next test starts from idle
    for (int i = 0; i < 20000 && !idle(); ++i) step();
    stats.expect(idle(), cycle_, "engines and slots drained");
  }

  bool idle() const {
    if (!front_end_.empty() || loading_ || slot_free_queue_.size() || !early_dispatch_.empty() ||
        !pending_dispatch_.empty())
      return false;
    for (int e = 0; e < kEngines; ++e) {
      if (decode_left_[e] > 0 || !readouts_[e].empty()) return false;
      for (int b = 0; b < kBanks; ++b)
        if (bank_[e][b] != Bank::kFree) return false;
    }
    return true;
  }

  void step() {
    drive();
    dut_->clk_i = 0;
    dut_->eval();
    observe();
    context_->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void check_rules_for(const Record& record, int queue) {
    int e = record.engine;
    int b = record.bank;
    stats.expect(bank_[e][b] == Bank::kFree, cycle_, "dispatch to a bank that is not free", e, b);
    for (int other = 0; other < kBanks; ++other) {
      bool spare = (bank_[e][other] == Bank::kResv || bank_[e][other] == Bank::kLoaded) && bank_owner_[e][other] == queue;
      stats.expect(!spare, cycle_, "second spare bank of one queue on one engine", queue, e);
    }
    stats.expect(slot_owner_[record.slot] < 0, cycle_, "dispatch to a held slot", record.slot);
    stats.expect(held_[queue] < slot_limit[queue], cycle_, "slot limit", held_[queue], slot_limit[queue]);
    int free_slots = 0;
    for (int s = 0; s < kOutSlots; ++s) free_slots += slot_owner_[s] < 0;
    int needy = 0;
    for (int q = 0; q < kQueues; ++q) needy += (q != queue) && enable[q] && held_[q] == 0;
    stats.expect(free_slots > needy, cycle_, "one slot kept for every other enabled queue", free_slots, needy);
  }

  int expected_status(const JobSpec& spec) const {
    if (spec.status != kOk) return spec.status;
    if (spec.llr == Llr::kError) return TB_INLINE ? kErrPool : kErrLlrBus;
    if (spec.llr == Llr::kWrongCount) return kErrLlrCount;
    if (spec.geom) return kErrHarqGeom;
    return kOk;
  }

  bool flush_expected = false;

  uint64_t loaded_at(int jid) const {
    auto found = loaded_at_.find(jid);
    return found == loaded_at_.end() ? 0 : found->second;
  }

 private:
  static constexpr uint64_t kNever = ~uint64_t(0);

  // one dispatch as the rules see it, with the cycles of its bank events
  struct Placed {
    int jid = 0;
    int queue = 0;
    int engine = 0;
    int bank = 0;
    long estimate = 0;  // as charged, scaled by the queue's last decode
    long full = 0;
    bool scale_open = false;  // a scale change landed next to the decision
    long fe_estimate = 0;
    int sparse = -1;  // expected mark, -1 where the decision cycle leaves it open
    uint64_t take = 0;
    uint64_t loaded = kNever;
    uint64_t start = kNever;
    uint64_t done = kNever;
    uint64_t freed = kNever;
  };

  // scale of queue q seen by a decision in cycle t, -1 when a change lands next to it
  int scale_at(int q, uint64_t t) const {
    int scale = 0;
    for (const auto& [at, value] : scale_log_[q]) {
      if (at + 1 >= t && at <= t + 1) return -1;
      if (at <= t) scale = value;
    }
    return scale;
  }

  Placed* placed_of(int jid) {
    for (auto it = placed_.rbegin(); it != placed_.rend(); ++it)
      if (it->jid == jid) return &*it;
    return nullptr;
  }
  void placed_loaded(int jid, uint64_t at) {
    if (Placed* p = placed_of(jid)) p->loaded = at;
  }
  void placed_started(int jid, uint64_t at) {
    if (Placed* p = placed_of(jid)) p->start = at;
  }
  void placed_done(int jid, uint64_t at) {
    if (Placed* p = placed_of(jid)) p->done = at;
  }
  void placed_freed(int jid, uint64_t at) {
    if (Placed* p = placed_of(jid)) p->freed = at;
  }

  // States as the scheduler holds them during cycle c. Events seen by the testbench in
  // cycle x take effect in the scheduler from cycle x + 1.
  static bool spare_at(const Placed& p, uint64_t c) { return p.take < c && (p.start == kNever || c <= p.start); }
  static bool held_at(const Placed& p, uint64_t c) { return p.take < c && (p.freed == kNever || c <= p.freed); }
  static bool loaded_at_cycle(const Placed& p, uint64_t c) {
    return p.loaded != kNever && p.loaded < c && (p.start == kNever || c <= p.start);
  }

  long remain_at(int engine, uint64_t c) const {
    for (const Placed& p : placed_) {
      if (p.engine != engine || p.start == kNever || c <= p.start) continue;
      if (p.done != kNever && c > p.done) continue;
      if (p.scale_open) return -1;
      long elapsed = long(c - p.start - 1);
      // a decode that outlasts its scaled estimate is taken to run to its full estimate
      if (p.estimate - elapsed > 0) return p.estimate - elapsed;
      return std::max(0L, p.full - elapsed);
    }
    return 0;
  }

  // start time of a new job on the engine; -1 when a mark or an estimate it depends on is open
  long start_time(int engine, uint64_t c, bool sparse) const {
    long total = remain_at(engine, c);
    if (total < 0) return -1;
    for (const Placed& p : placed_) {
      if (p.engine != engine || !spare_at(p, c)) continue;
      if (p.scale_open) return -1;
      if (sparse && p.sparse < 0) return -1;
      if (!sparse || p.sparse == 1) total += p.estimate;
    }
    return total;
  }

  // The sparse mark the rules give a decision of queue q taken in cycle t, -1 when open: set
  // when the queue holds no other job that waits to start, or when the last transport block
  // whose first block was parsed before the decision is sparse.
  int sparse_at(int q, size_t index, uint64_t t) const {
    int alone = -2;
    for (uint64_t c = t - 3; c <= t - 1; ++c) {
      long stored = 0;
      for (uint64_t at : accepted_at_[q]) stored += at < c;
      stored -= long(index);
      bool waiting = false;
      for (const Placed& p : placed_)
        if (p.queue == q && spare_at(p, c)) waiting = true;
      int now = stored == 1 && !waiting;
      if (alone == -2) alone = now;
      if (alone != now) alone = -1;
    }
    int block = 0;
    for (const auto& [at, parsed] : first_parsed_[q]) {
      if (at + 6 >= t && at <= t) {
        block = -1;
        break;
      }
      if (at < t) block = parsed;
    }
    if (alone == 1 || block == 1) return 1;
    if (alone < 0 || block < 0) return -1;
    return 0;
  }

  // Whether queue q holds a job that waits to start (stored, reserved or loaded) in this cycle,
  // as the scheduler sees it. holds_open_ is set where the testbench cannot tell.
  bool holds_at_parse(int q) {
    holds_open_ = false;
    size_t accepted = accepted_at_[q].size() - 1;
    for (size_t n = registered[q].size(); n < accepted && n < jobs[q].size(); ++n) {
      if (expected_status(jobs[q][n]) != kOk || flush_expected) {
        holds_open_ = true;
        continue;
      }
      return true;
    }
    for (int e = 0; e < kEngines; ++e) {
      for (int b = 0; b < kBanks; ++b) {
        if (bank_owner_[e][b] != q) continue;
        if (bank_[e][b] == Bank::kResv) return true;
        if (bank_[e][b] == Bank::kLoaded || bank_[e][b] == Bank::kDecode) {
          // the testbench may see a start a cycle before the scheduler does
          if (bank_[e][b] == Bank::kDecode && last_start_[e] + 2 >= cycle_) holds_open_ = true;
          if (bank_[e][b] == Bank::kLoaded) return true;
        }
      }
    }
    return false;
  }

  // front-end work ahead of a new job: the loads of reserved banks
  long backlog_at(uint64_t c) const {
    long total = 0;
    for (const Placed& p : placed_)
      if (p.take < c && (p.loaded == kNever || c <= p.loaded)) total += p.fe_estimate;
    return total;
  }

  bool can_take(int q, int engine, uint64_t c) const {
    int used = 0;
    for (const Placed& p : placed_) {
      if (p.engine != engine) continue;
      if (held_at(p, c)) ++used;
      if (p.queue == q && spare_at(p, c)) return false;
    }
    return used < kBanks;
  }

  int lowest_free_bank(int engine, uint64_t c) const {
    bool held[kBanks] = {};
    for (const Placed& p : placed_)
      if (p.engine == engine && held_at(p, c)) held[p.bank] = true;
    for (int b = 0; b < kBanks; ++b)
      if (!held[b]) return b;
    return -1;
  }

  // engine and bank of a dispatch against the rules, evaluated over the cycles the
  // pipelined choice may have seen
  void check_placement(const Record& record, int q, int index) {
    auto found = take_cycle_.find(record.jid);
    if (found == take_cycle_.end()) return;
    uint64_t t = found->second;
    Placed placed;
    placed.jid = record.jid;
    placed.queue = q;
    placed.engine = record.engine;
    placed.bank = record.bank;
    int scale = scale_at(q, t);
    placed.full = jobs[q][size_t(index)].estimate;
    placed.estimate = placed.full >> std::max(0, scale);
    placed.scale_open = scale < 0;
    placed.fe_estimate = jobs[q][size_t(index)].fe_estimate;
    placed.take = t;
    placed.sparse = sparse_at(q, size_t(index), t);
    int want = -2;
    bool open = placed.sparse < 0 || scale < 0;
    for (uint64_t c = t - 4; c <= t - 1 && !open; ++c) {
      bool can0 = can_take(q, 0, c);
      bool can1 = can_take(q, 1, c);
      // -1: the rules hold the job back
      int pick = -1;
      // a sparse job that misses the next swap waits for the job of another queue loaded there
      long ready = backlog_at(c - 4) + placed.fe_estimate;
      // the load time may be a cycle younger than the start times it is compared with
      if (backlog_at(c - 3) != backlog_at(c - 4)) {
        open = true;
        break;
      }
      long time[2];
      for (int e = 0; e < kEngines; ++e) {
        long all = start_time(e, c - 3, false);
        long sparse = start_time(e, c - 3, true);
        if (sparse < 0 || all < 0) {
          open = true;
          break;
        }
        time[e] = placed.sparse == 1 && sparse >= ready ? sparse : all;
      }
      if (open) break;
      bool sooner = time[1] < time[0] && ready < time[0];
      bool no_later = time[1] <= time[0] || time[1] <= ready;
      if (can0 && can1) {
        pick = sooner ? 1 : 0;
      } else if (can1) {
        pick = no_later ? 1 : -1;
      } else if (can0) {
        pick = sooner ? -1 : 0;
      }
      if (c > t - 4 && want != pick) {
        open = true;
        break;
      }
      want = pick;
    }
    if (!open) {
      ++model_engines;
      stats.expect(want >= 0, cycle_, "dispatch to the engine where the job starts later", record.engine);
    }
    if (!open && (want < 0 || record.engine != want) && getenv("TB_DEBUG")) {
      std::printf("debug jid %d take %llu sparse %d fe %ld\n", record.jid, (unsigned long long)t, placed.sparse,
                  placed.fe_estimate);
      for (uint64_t c = t - 8; c <= t; ++c)
        std::printf("  c %llu can %d %d all %ld %ld sparse %ld %ld backlog %ld\n", (unsigned long long)c,
                    can_take(q, 0, c), can_take(q, 1, c), start_time(0, c, false), start_time(1, c, false),
                    start_time(0, c, true), start_time(1, c, true), backlog_at(c));
      for (const Placed& p : placed_)
        std::printf("  placed jid %d e %d est %ld full %ld take %llu loaded %llu start %llu\n", p.jid, p.engine, p.estimate, p.full,
                    (unsigned long long)p.take, (unsigned long long)p.loaded, (unsigned long long)p.start);
    }
    if (!open && want >= 0) {
      stats.expect(record.engine == want, cycle_, "engine where the job would start first", record.engine, want);
      stats.expect(record.bank == lowest_free_bank(want, t - 1), cycle_, "lowest free bank", record.bank,
                   lowest_free_bank(want, t - 1));
    }
    placed_.push_back(placed);
  }

  // the bank started at a swap: the oldest sparse job first; among the others the deficits,
  // which this testbench does not model, decide, so only a loaded bank is required
  void check_start(int engine, int jid) {
    uint64_t c = cycle_ - 1;
    std::vector<const Placed*> loaded;
    for (const Placed& p : placed_)
      if (p.engine == engine && loaded_at_cycle(p, c)) loaded.push_back(&p);
    int chosen[2] = {-1, -1};
    for (int guess = 0; guess < 2; ++guess) {
      const Placed* best = nullptr;
      bool any_sparse = false;
      for (const Placed* p : loaded) any_sparse |= (p->sparse < 0 ? guess : p->sparse) == 1;
      for (const Placed* p : loaded) {
        bool sparse = (p->sparse < 0 ? guess : p->sparse) == 1;
        if (any_sparse && !sparse) continue;
        if (best == nullptr || p->loaded < best->loaded) best = p;
      }
      chosen[guess] = best == nullptr ? -1 : best->jid;
    }
    if (chosen[0] != chosen[1] || chosen[0] < 0) return;
    bool sparse_chosen = false;
    for (const Placed* p : loaded) sparse_chosen |= p->jid == chosen[0] && p->sparse == 1;
    if (!sparse_chosen) return;
    ++model_starts;
    stats.expect(jid == chosen[0], cycle_, "start choice: the oldest sparse job first", jid, chosen[0]);
  }

  struct Timed {
    uint64_t at;
    int jid;
    int count;
    bool error;
  };

  void put_wide(uint32_t* words, int bit, int width, uint64_t value) {
    for (int i = 0; i < width; ++i) {
      int position = bit + i;
      uint32_t mask = 1u << (position % 32);
      if ((value >> i) & 1) {
        words[position / 32] |= mask;
      } else {
        words[position / 32] &= ~mask;
      }
    }
  }

  void drive() {
    // configuration
    uint32_t weights[4] = {};
    uint32_t limits[3] = {};
    uint32_t shares[5] = {};
    uint32_t enables = 0;
    for (int q = 0; q < kQueues; ++q) {
      put_wide(weights, q * 8, 8, uint64_t(weight[q]));
      put_wide(limits, q * 6, 6, uint64_t(slot_limit[q]));
      put_wide(shares, q * 10, 10, uint64_t(share[q]));
      enables |= uint32_t(enable[q]) << q;
    }
    for (int w = 0; w < 4; ++w) dut_->weight_i[w] = weights[w];
    for (int w = 0; w < 3; ++w) dut_->slot_limit_i[w] = limits[w];
    for (int w = 0; w < 5; ++w) dut_->share_i[w] = shares[w];
    dut_->enable_i = enables;
    dut_->quantum_i = uint32_t(quantum);
    dut_->fe_quantum_i = uint32_t(fe_quantum);
    dut_->flush_active_i = flush_mask;

    // parser: next job of a random queue, never more than one ring of jobs in flight
    if (!job_valid_) {
      int q = std::uniform_int_distribution<int>(0, kQueues - 1)(rng_);
      if (parser_fill) {
        // keep every queue backlogged: the queue with the fewest stored jobs goes next
        int best = -1;
        for (int other = 0; other < kQueues; ++other) {
          if (next_submit[other] >= jobs[other].size()) continue;
          if (best < 0 || stored(other) < stored(best)) best = other;
        }
        if (best >= 0) q = best;
      }
      size_t n = next_submit[q];
      if (n < jobs[q].size() && n < registered[q].size() + kSlots && percent() < 60 && slot_clear(q, n) &&
          jobs[q][n].not_before <= cycle_) {
        job_valid_ = true;
        job_queue_ = q;
        present_at_ = cycle_ + uint64_t(std::uniform_int_distribution<int>(0, 30)(rng_));
        JobSpec& spec = jobs[q][n];
        if (TB_INLINE && spec.llr != Llr::kNever) {
          long at = long(cycle_) + std::max(0, spec.llr_delay + 30);
          pool_done_.push_back(Timed{uint64_t(std::max<long>(long(cycle_), at)), spec.jid(),
                                     spec.llr == Llr::kWrongCount ? spec.e - 1 : spec.e, spec.llr == Llr::kError});
        }
      }
    }
    dut_->job_valid_i = job_valid_ && present_at_ <= cycle_;
    if (job_valid_) {
      JobSpec& spec = jobs[job_queue_][next_submit[job_queue_]];
      dut_->job_jid_i = spec.jid();
      dut_->job_status_i = spec.status;
      dut_->job_e_i = spec.e;
      dut_->job_beats_i = spec.beats();
      dut_->job_estimate_i = spec.estimate;
      dut_->job_fe_estimate_i = spec.fe_estimate;
      dut_->job_tag_i = spec.tag;
      dut_->job_cb_index_i = uint32_t(spec.cb_index);
    }

    // llr completions from the pool model
    dut_->llr_done_valid_i = 0;
    for (size_t i = 0; i < pool_done_.size(); ++i) {
      if (pool_done_[i].at <= cycle_) {
        dut_->llr_done_valid_i = 1;
        dut_->llr_done_jid_i = pool_done_[i].jid;
        dut_->llr_done_count_i = pool_done_[i].count;
        dut_->llr_done_error_i = pool_done_[i].error;
        pool_done_.erase(pool_done_.begin() + long(i));
        break;
      }
    }
    dut_->fetch_ready_i = percent() < ready_percent;

    // harq manager
    dut_->harq_req_ready_i = percent() < ready_percent;
    dut_->harq_rsp_valid_i = 0;
    if (harq_pending_ && harq_at_ <= cycle_) {
      dut_->harq_rsp_valid_i = 1;
      dut_->harq_rsp_act_i = harq_act_;
      dut_->harq_rsp_geom_error_i = harq_geom_;
      dut_->harq_rsp_cols_i = 30;
      harq_pending_ = false;
    }

    // front end, output packer, engines
    dut_->dispatch_ready_i = percent() < ready_percent;
    dut_->register_ready_i = percent() < ready_percent;
    dut_->loaded_valid_i = 0;
    if (loading_ && load_left_ == 0) {
      int jid = front_end_.front();
      Record& record = dispatched_[jid];
      dut_->loaded_valid_i = 1;
      dut_->loaded_engine_i = record.engine;
      dut_->loaded_bank_i = record.bank;
      dut_->loaded_jid_i = jid;
      stats.expect(bank_[record.engine][record.bank] == Bank::kResv, cycle_, "loaded bank was reserved");
      bank_[record.engine][record.bank] = Bank::kLoaded;
      placed_loaded(jid, cycle_);
      release_la_pages(jid);
      loaded_at_[jid] = cycle_;
      front_end_.pop_front();
      loading_ = false;
    } else if (loading_) {
      --load_left_;
    }
    if (!loading_ && !front_end_.empty() && dispatched_.count(front_end_.front())) {
      loading_ = true;
      load_left_ = std::max(2, job_for(front_end_.front()).fe_estimate / 16);
    }

    uint32_t start_ready = 0;
    uint32_t done_valid = 0;
    uint32_t done_bank = 0;
    uint32_t free_valid = 0;
    uint32_t free_bank = 0;
    uint32_t done_cycles[2] = {};
    if (paired_done && decode_left_[0] == 1 && decode_left_[1] > 1) ++decode_left_[0];
    if (paired_done && decode_left_[1] == 1 && decode_left_[0] > 1) ++decode_left_[1];
    for (int e = 0; e < kEngines; ++e) {
      if (decode_left_[e] > 0) {
        if (--decode_left_[e] == 0) {
          done_at[decode_jid_[e]] = cycle_;
          placed_done(decode_jid_[e], cycle_);
          // the scale reaches the estimate of a decision four cycles later
          scale_log_[decode_jid_[e] / kSlots].push_back(
              {cycle_ + 4, scale_from(job_for(decode_jid_[e]).estimate, decode_cycles_[e])});
          done_valid |= 1u << e;
          done_bank |= uint32_t(decode_bank_[e]) << (2 * e);
          done_cycles[e] = uint32_t(decode_cycles_[e]);
          bank_[e][decode_bank_[e]] = Bank::kReadout;
          readouts_[e].push_back({cycle_ + 3 + uint64_t(percent() % 20), decode_bank_[e], decode_jid_[e]});
        }
      }
      if (decode_left_[e] == 0 && !(done_valid >> e & 1)) start_ready |= 1u << e;
      if (!readouts_[e].empty() && readouts_[e].front().at <= cycle_) {
        free_valid |= 1u << e;
        free_bank |= uint32_t(readouts_[e].front().jid_bank) << (2 * e);
        bank_[e][readouts_[e].front().jid_bank] = Bank::kFree;
        placed_freed(readouts_[e].front().jid, cycle_);
        slot_free_queue_.push_back({cycle_ + uint64_t(percent() % 30), dispatched_[readouts_[e].front().jid].slot});
        readouts_[e].pop_front();
      }
    }
    dut_->start_ready_i = start_ready;
    dut_->done_valid_i = done_valid;
    dut_->done_bank_i = done_bank;
    dut_->done_cycles_i = (uint64_t(done_cycles[1]) << 20) | done_cycles[0];
    dut_->bank_free_valid_i = free_valid;
    dut_->bank_free_i = free_bank;
    dut_->slot_free_valid_i = 0;
    if (!slot_free_queue_.empty() && slot_free_queue_.front().at <= cycle_) {
      int slot = slot_free_queue_.front().jid_bank;
      dut_->slot_free_valid_i = 1;
      dut_->slot_free_i = slot;
      stats.expect(slot_owner_[slot] >= 0, cycle_, "slot freed twice in the packer model", slot);
      if (slot_owner_[slot] >= 0) --held_[slot_owner_[slot]];
      slot_owner_[slot] = -1;
      slot_free_queue_.pop_front();
    }
  }

  void release_la_pages(int jid) {
    auto found = la_job_pages_.find(jid);
    if (found == la_job_pages_.end()) return;
    la_pages_[jid / kSlots] -= found->second;
    la_job_pages_.erase(found);
  }

  const JobSpec& job_for(int jid) { return job_of(dispatched_[jid].tag); }

  bool slot_clear(int q, size_t n) {
    // the slot of job n is free once job n - 32 left its slot and its engine
    if (n < size_t(kSlots)) return true;
    return dispatched_.count(jobs[q][n].jid()) == 0;
  }

  void observe() {
    if (!dut_->rst_ni) return;
    if (dut_->job_valid_i && dut_->job_ready_o) {
      accepted_at_[job_queue_].push_back(cycle_);
      if (jobs[job_queue_][next_submit[job_queue_]].cb_index == 0)
        first_parsed_[job_queue_].push_back({cycle_, holds_at_parse(job_queue_) ? 0 : holds_open_ ? -1 : 1});
      stats.expect(jobs[job_queue_][next_submit[job_queue_]].seq == int(next_submit[job_queue_]), cycle_, "parser order");
      ++next_submit[job_queue_];
      job_valid_ = false;
    }

    if (dut_->pool_free_valid_o) {
      int jid = dut_->pool_free_jid_o;
      freed_.insert(jid);
      release_la_pages(jid);
      // the pool drops the completion of a released chain
      for (size_t i = 0; i < pool_done_.size(); ++i) {
        if (pool_done_[i].jid == jid && pool_done_[i].at > cycle_) pool_done_.erase(pool_done_.begin() + long(i--));
      }
    }

    if (dut_->fetch_valid_o && dut_->fetch_ready_i) {
      int jid = dut_->fetch_jid_o;
      int q = jid / kSlots;
      size_t n = fetched_[q]++;
      while (n < jobs[q].size() && jobs[q][n].status != kOk) n = fetched_[q]++;
      stats.expect(n < jobs[q].size(), cycle_, "fetch beyond the submitted jobs", q);
      if (n < jobs[q].size()) {
        JobSpec& spec = jobs[q][n];
        stats.expect(jid == spec.jid(), cycle_, "fetch in queue order", jid, spec.jid());
        stats.expect(int(dut_->fetch_beats_o) == spec.beats(), cycle_, "fetch beats", dut_->fetch_beats_o, spec.beats());
        stats.expect(int(dut_->fetch_llrs_o) == spec.e, cycle_, "fetch llrs", dut_->fetch_llrs_o, spec.e);
        stats.expect(dut_->fetch_addr_o == spec.tag, cycle_, "fetch address");
        la_pages_[q] += (spec.beats() + 63) / 64;
        stats.expect(la_pages_[q] <= share[q], cycle_, "fetch within the share", la_pages_[q], share[q]);
        la_job_pages_[jid] = (spec.beats() + 63) / 64;
        if (spec.llr != Llr::kNever) {
          pool_done_.push_back(Timed{cycle_ + 2 + uint64_t(percent() % 40), jid,
                                     spec.llr == Llr::kWrongCount ? spec.e - 1 : spec.e, spec.llr == Llr::kError});
        }
      }
    }

    if (dut_->harq_req_valid_o && dut_->harq_req_ready_i) {
      stats.expect(!harq_pending_, cycle_, "second harq request before the response");
      int jid = dut_->harq_req_jid_o;
      harq_pending_ = true;
      harq_at_ = cycle_ + 1 + uint64_t(percent() % 4);
      harq_act_ = percent() % 3;
      int q = jid / kSlots;
      size_t n = registered[q].size();
      harq_geom_ = n < jobs[q].size() && jobs[q][n].geom;
      stats.expect(n < jobs[q].size() && jobs[q][n].jid() == jid, cycle_, "harq request for the queue head", jid);
      // with every ready high the decision was taken three cycles before the request
      take_cycle_[jid] = cycle_ - 3;

    }

    if (dut_->register_valid_o && dut_->register_ready_i) {
      Record record{int(dut_->register_jid_o), dut_->register_tag_o, int(dut_->register_status_o),
                    int(dut_->register_engine_o), int(dut_->register_bank_o), int(dut_->register_slot_o)};
      int q = int(record.tag >> 24);
      int n = int(record.tag & 0xffffff);
      stats.expect(q == record.jid / kSlots, cycle_, "record on its own queue", q, record.jid / kSlots);
      stats.expect(n == int(registered[q].size()), cycle_, "strict submission order", n, long(registered[q].size()));
      if (n < int(jobs[q].size())) {
        JobSpec& spec = jobs[q][n];
        bool decided_early = take_cycle_.count(record.jid) && take_cycle_[record.jid] <= flush_cycle_ &&
                             record.status != kFlushed;
        int want = flush_expected && (flush_mask >> q & 1) && !decided_early
                       ? kFlushed
                       : expected_status(spec);
        stats.expect(record.status == want, cycle_, "completion status", record.status, want);
        bool was_freed = freed_.erase(record.jid) != 0;
        stats.expect(was_freed == (record.status != kOk), cycle_, "pool release exactly for retired jobs",
                     was_freed, record.status);
        if (record.status == kOk) {
          check_rules_for(record, q);
          if (model_checks) check_placement(record, q, n);
          bank_[record.engine][record.bank] = Bank::kResv;
          bank_owner_[record.engine][record.bank] = q;
          slot_owner_[record.slot] = q;
          ++held_[q];
          dispatched_[record.jid] = record;
          if (!early_dispatch_.empty()) {
            stats.expect(early_dispatch_.front() == record.jid, cycle_, "registration order equals dispatch order",
                         record.jid, early_dispatch_.front());
            early_dispatch_.pop_front();
          } else {
            pending_dispatch_.push_back(record.jid);
          }
          engine_cycles[q] += uint64_t(spec.actual);
          fe_cycles[q] += uint64_t(spec.fe_estimate);
        }
      }
      registered[q].push_back(record);
      take_cycle_.erase(record.jid);
    }

    if (dut_->dispatch_valid_o && dut_->dispatch_ready_i) {
      int jid = dut_->dispatch_jid_o;
      // the two records of a dispatch may complete their handshakes in either order
      if (!pending_dispatch_.empty()) {
        stats.expect(pending_dispatch_.front() == jid, cycle_, "dispatch order equals registration order", jid,
                     pending_dispatch_.front());
        pending_dispatch_.pop_front();
      } else {
        early_dispatch_.push_back(jid);
      }
      dispatch_order.push_back(jid);
      front_end_.push_back(jid);
    }

    for (int e = 0; e < kEngines; ++e) {
      if ((dut_->start_valid_o >> e & 1) && (dut_->start_ready_i >> e & 1)) {
        int bank = (dut_->start_bank_o >> (2 * e)) & 3;
        int jid = (dut_->start_jid_o >> (9 * e)) & 0x1ff;
        stats.expect(bank_[e][bank] == Bank::kLoaded, cycle_, "start of a bank that is not loaded", e, bank);
        stats.expect(dispatched_.count(jid) && dispatched_[jid].bank == bank && dispatched_[jid].engine == e, cycle_,
                     "start names the job loaded in the bank", jid);
        if (model_checks) check_start(e, jid);
        if (jid / kSlots != 0 && loaded_at_.count(jid)) light_waits.push_back(cycle_ - loaded_at_[jid]);
        placed_started(jid, cycle_);
        bank_[e][bank] = Bank::kDecode;
        last_start_[e] = cycle_;
        decode_bank_[e] = bank;
        decode_jid_[e] = jid;
        decode_cycles_[e] = job_for(jid).actual;
        decode_left_[e] = std::max(1, decode_cycles_[e] / decode_divisor);
        start_order[e].push_back(jid);
        started_at[jid] = cycle_;
      }
    }
    if (dut_->slot_free_valid_i) {
      for (auto it = dispatched_.begin(); it != dispatched_.end(); ++it) {
        if (it->second.slot == int(dut_->slot_free_i)) {
          dispatched_.erase(it);
          break;
        }
      }
    }
  }

  struct Event {
    uint64_t at;
    int jid_bank;
    int jid;
  };

  std::mt19937 rng_;
  VerilatedContext* context_;
  std::unique_ptr<Vgdr_sched_tb> dut_;
  uint64_t cycle_ = 0;
  bool job_valid_ = false;
  uint64_t present_at_ = 0;
  int job_queue_ = 0;
  std::vector<Timed> pool_done_;
  std::set<int> freed_;
  bool harq_pending_ = false;
  uint64_t harq_at_ = 0;
  int harq_act_ = 0;
  bool harq_geom_ = false;
  std::map<int, Record> dispatched_;
  std::deque<int> pending_dispatch_;
  std::deque<int> early_dispatch_;
  std::vector<std::pair<uint64_t, int>> scale_log_[kQueues];
  std::deque<int> front_end_;
  bool loading_ = false;
  int load_left_ = 0;
  Bank bank_[kEngines][kBanks] = {};
  int bank_owner_[kEngines][kBanks] = {};
  int slot_owner_[kOutSlots] = {-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1,
                                -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1};
  int held_[kQueues] = {};
  int decode_left_[kEngines] = {};
  int decode_bank_[kEngines] = {};
  int decode_jid_[kEngines] = {};
  int decode_cycles_[kEngines] = {};
  std::deque<Event> readouts_[kEngines];
  std::deque<Event> slot_free_queue_;
  size_t fetched_[kQueues] = {};
  int slot_skip_[kQueues] = {};
  std::vector<uint64_t> accepted_at_[kQueues];
  std::vector<std::pair<uint64_t, int>> first_parsed_[kQueues];
  uint64_t last_start_[kEngines] = {};
  bool holds_open_ = false;
  std::map<int, uint64_t> take_cycle_;
  std::vector<Placed> placed_;
  uint64_t flush_cycle_ = kNever;
  int la_pages_[kQueues] = {};
  std::map<int, int> la_job_pages_;
};

JobSpec plain(std::mt19937& rng, int queue) {
  JobSpec spec;
  spec.queue = queue;
  spec.estimate = std::uniform_int_distribution<int>(800, 3000)(rng);
  spec.actual = int(spec.estimate * std::uniform_real_distribution<double>(0.4, 1.0)(rng));
  spec.fe_estimate = std::uniform_int_distribution<int>(40, 120)(rng);
  spec.e = std::uniform_int_distribution<int>(32, 6000)(rng);
  spec.llr_delay = std::uniform_int_distribution<int>(-20, 60)(rng);
  return spec;
}

enum class Mix { kEngine, kFrontEnd, kPairedDone, kEarlyStop, kWide };

// engine-cycle shares follow the weights as the reference round robin predicts
void test_weights(uint32_t seed, Stats& total, Mix mix, bool check_shares = true) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  const bool fe_bound = mix == Mix::kFrontEnd;
  const int active = mix == Mix::kWide ? kQueues : 8;
  int weights[kQueues] = {4, 1, 1, 1, 2, 1, 3, 1};
  if (mix == Mix::kWide) {
    // weights 1 to 255 across the 16 queues
    for (int q = 0; q < kQueues; ++q) weights[q] = 1 + q * 254 / (kQueues - 1);
  }
  int weight_sum = 0;
  for (int q = 0; q < active; ++q) weight_sum += weights[q];
  for (int q = 0; q < kQueues; ++q) {
    bench.weight[q] = q < active ? weights[q] : 1;
    bench.enable[q] = q < active;
    bench.slot_limit[q] = 32;
  }
  bench.ready_percent = 100;
  bench.model_checks = true;
  bench.paired_done = mix == Mix::kPairedDone;
  bench.parser_fill = true;
  if (mix == Mix::kEarlyStop) bench.decode_divisor = 1;
  if (fe_bound) {
    bench.quantum = 60000;
    bench.fe_quantum = 256;
  }
  if (mix == Mix::kWide) {
    // a round must be far below one job of the heaviest queue, or the window sees a single round
    bench.quantum = 8;
    bench.fe_quantum = 8;
  }
  const size_t window = 900;
  for (int q = 0; q < active; ++q) {
    int count = mix == Mix::kWide ? std::max(24, int(3 * window * weights[q] / weight_sum)) : 160 * weights[q];
    for (int i = 0; i < count; ++i) {
      JobSpec spec = plain(bench.rng(), q);
      spec.llr_delay = 0;
      if (fe_bound) spec.fe_estimate = std::uniform_int_distribution<int>(100, 1500)(bench.rng());
      if (mix == Mix::kEarlyStop) spec.actual = std::max(1, spec.estimate / 20);
      bench.add_job(spec);
    }
  }
  bench.reset();
  while (bench.dispatch_order.size() < window && bench.cycle() < 3000000) bench.step();
  bench.stats.expect(bench.dispatch_order.size() >= window, bench.cycle(), "weights run dispatched the window");

  // the reference serves the same job lists with every queue always waiting
  DwrrReference reference;
  size_t used[kQueues] = {};
  double reference_share[kQueues] = {};
  double rtl_share[kQueues] = {};
  double reference_total = 0;
  double rtl_total = 0;
  for (size_t i = 0; i < window; ++i) {
    std::vector<bool> eligible(kQueues, false);
    std::vector<JobSpec*> head(kQueues, nullptr);
    for (int q = 0; q < active; ++q) {
      if (used[q] < bench.jobs[q].size()) {
        eligible[q] = true;
        head[q] = &bench.jobs[q][used[q]];
      }
    }
    int q = reference.next(eligible, bench.weight, bench.quantum, bench.fe_quantum, head);
    if (q < 0) break;
    double cost = fe_bound ? head[q]->fe_estimate : head[q]->actual;
    reference_share[q] += cost;
    reference_total += cost;
    ++used[q];
  }
  size_t taken[kQueues] = {};
  for (size_t i = 0; i < window && i < bench.dispatch_order.size(); ++i) {
    int q = bench.dispatch_order[i] / kSlots;
    JobSpec& spec = bench.jobs[q][taken[q]++];
    double cost = fe_bound ? spec.fe_estimate : spec.actual;
    rtl_share[q] += cost;
    rtl_total += cost;
  }
  for (int q = 0; q < active; ++q) {
    double want = reference_share[q] / reference_total;
    double got = rtl_share[q] / rtl_total;
    std::printf("  %s share of queue %d (weight %d): reference %.3f, rtl %.3f\n", fe_bound ? "front-end" : "engine", q,
                weights[q], want, got);
    if (check_shares)
      bench.stats.expect(std::fabs(got - want) <= 0.03, bench.cycle(), "share against the reference",
                         long(got * 1000), long(want * 1000));
  }
  std::printf("  rule checks: %llu engine choices, %llu starts\n", (unsigned long long)bench.model_engines,
              (unsigned long long)bench.model_starts);
  bench.stats.expect(bench.model_starts > 0 && bench.model_engines > 0, bench.cycle(), "rule checks ran");
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the weights run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// mixed traffic: malformed jobs, llr errors, geometry errors, slot limits, random handshakes
void test_mixed(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  std::uniform_int_distribution<int> limit(1, 6);
  for (int q = 0; q < kQueues; ++q) {
    bench.weight[q] = 1 + q % 3;
    bench.slot_limit[q] = limit(bench.rng());
    bench.enable[q] = q != 15;
  }
  for (int q = 0; q < kQueues; ++q) {
    for (int i = 0; i < 70; ++i) {
      JobSpec spec = plain(bench.rng(), q);
      int kind = bench.percent();
      if (kind < 8) {
        spec.status = kErrE;
        spec.llr = bench.percent() < 50 ? Llr::kNever : Llr::kGood;
      } else if (kind < 13) {
        spec.llr = Llr::kWrongCount;
      } else if (kind < 17) {
        spec.llr = Llr::kError;
      } else if (kind < 21) {
        spec.geom = true;
      }
      bench.add_job(spec);
    }
  }
  bench.reset();
  bench.run_until_done(4000000);
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the mixed run");
  std::printf("  mixed run: %llu cycles\n", (unsigned long long)bench.cycle());
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// a flushed queue retires its waiting jobs in order while other queues run on
void test_flush(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  for (int i = 0; i < 12; ++i) {
    JobSpec spec = plain(bench.rng(), 3);
    spec.llr = Llr::kNever;
    bench.add_job(spec);
  }
  for (int i = 0; i < 20; ++i) bench.add_job(plain(bench.rng(), 6));
  bench.reset();
  for (int i = 0; i < 3000; ++i) bench.step();
  bench.stats.expect(bench.completed(3) == 0, bench.cycle(), "jobs without llrs wait", long(bench.completed(3)));
  bench.flush_mask = 1u << 3;
  bench.flush_expected = true;
  bench.run_until_done(400000);
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the flush run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// descriptors dropped by a flush leave a gap in the ring slots of the next parsed jobs
void test_flush_gap(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  for (int i = 0; i < 6; ++i) {
    JobSpec spec = plain(bench.rng(), 5);
    spec.llr = Llr::kNever;
    bench.add_job(spec);
  }
  for (int i = 0; i < 20; ++i) bench.add_job(plain(bench.rng(), 9));
  bench.reset();
  for (int i = 0; i < 3000; ++i) bench.step();
  bench.flush(1u << 5);
  for (int i = 0; i < 200000 && bench.completed(5) < 6; ++i) bench.step();
  bench.stats.expect(bench.completed(5) == 6, bench.cycle(), "flushed jobs retired", long(bench.completed(5)));
  for (int i = 0; i < 50; ++i) bench.step();

  const int dropped = 2;
  bench.end_flush(5, dropped);
  for (int i = 0; i < 8; ++i) bench.add_job(plain(bench.rng(), 5));
  bench.run_until_done(400000);
  for (size_t n = 6; n < bench.registered[5].size(); ++n) {
    const Record& record = bench.registered[5][n];
    bench.stats.expect(record.jid == 5 * kSlots + int(n) + dropped, bench.cycle(), "ring slot after the gap",
                       record.jid, 5 * kSlots + int(n) + dropped);
    bench.stats.expect(record.status == kOk, bench.cycle(), "job after the gap completes", record.status);
  }
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the flush-gap run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// the loaded job of the queue with the larger deficit starts first at a swap
void test_start_choice(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  for (int i = 0; i < 12; ++i) {
    JobSpec spec = plain(bench.rng(), 0);
    spec.estimate = 20000;
    spec.actual = 3000;
    spec.llr_delay = 0;
    bench.add_job(spec);
  }
  bench.ready_percent = 100;
  bench.reset();
  for (int i = 0; i < 1200; ++i) bench.step();
  JobSpec late = plain(bench.rng(), 1);
  late.estimate = 100;
  late.actual = 100;
  late.llr_delay = 0;
  bench.add_job(late);
  int late_jid = late.queue * kSlots;
  bench.run_until_done(400000);

  // after the late job is loaded, the next start on its engine is the late job
  bool found = false;
  for (int e = 0; e < kEngines; ++e) {
    auto& order = bench.start_order[e];
    auto it = std::find(order.begin(), order.end(), late_jid);
    if (it == order.end()) continue;
    found = true;
    uint64_t loaded = bench.loaded_at(late_jid);
    for (auto before = order.begin(); before != it; ++before) {
      uint64_t started = bench.started_at[*before];
      // a start chosen before the load may still be accepted in the next two cycles
      bench.stats.expect(started <= loaded + 2, bench.cycle(), "queue-0 job started ahead of the late job",
                         long(started), long(loaded));
    }
  }
  bench.stats.expect(found, bench.cycle(), "late job started");
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the start run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// Two code blocks of one transport block, parsed together, against loaded spares of a
// backlogged queue: both blocks are sparse and start at the next swap of their engines.
void test_tb_pair(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  for (int i = 0; i < 12; ++i) {
    JobSpec spec = plain(bench.rng(), 0);
    spec.estimate = 20000;
    spec.actual = 3000;
    spec.llr_delay = 0;
    bench.add_job(spec);
  }
  bench.ready_percent = 100;
  bench.reset();
  for (int i = 0; i < 1200; ++i) bench.step();
  for (int block = 0; block < 2; ++block) {
    // a large estimate leaves queue 1 with the smaller deficit, so only the mark can start it
    JobSpec spec = plain(bench.rng(), 1);
    spec.estimate = 20000;
    spec.actual = 100;
    spec.llr_delay = 0;
    spec.cb_index = block;
    bench.add_job(spec);
  }
  bench.run_until_done(400000);

  for (int block = 0; block < 2; ++block) {
    int jid = kSlots + block;
    bool found = false;
    for (int e = 0; e < kEngines; ++e) {
      auto& order = bench.start_order[e];
      auto it = std::find(order.begin(), order.end(), jid);
      if (it == order.end()) continue;
      found = true;
      uint64_t loaded = bench.loaded_at(jid);
      for (auto before = order.begin(); before != it; ++before) {
        if (*before / kSlots != 0) continue;
        uint64_t started = bench.started_at[*before];
        bench.stats.expect(started <= loaded + 2, bench.cycle(), "queue-0 spare started ahead of a transport-block job",
                           long(started), long(loaded));
      }
    }
    bench.stats.expect(found, bench.cycle(), "transport-block job started", jid);
  }
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the transport-block run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// queue 0 floods with long jobs while seven queues post single jobs at their share
void test_flood(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  bench.ready_percent = 100;
  bench.model_checks = true;
  bench.decode_divisor = 1;
  for (int q = 0; q < 8; ++q) bench.slot_limit[q] = 8;
  const int flood_estimate = 2928;
  const int light_estimate = 2200;
  for (int i = 0; i < 90; ++i) {
    JobSpec spec = plain(bench.rng(), 0);
    spec.estimate = flood_estimate;
    spec.actual = flood_estimate;
    spec.fe_estimate = 800;
    spec.llr_delay = 0;
    bench.add_job(spec);
  }
  // one job per queue every eight light decodes over two engines, at a random phase
  const uint64_t interval = uint64_t(light_estimate) * 8 / 2;
  for (int q = 1; q < 8; ++q) {
    uint64_t phase = uint64_t(std::uniform_int_distribution<int>(0, int(interval))(bench.rng()));
    for (int i = 0; i < 10; ++i) {
      JobSpec spec = plain(bench.rng(), q);
      spec.estimate = light_estimate;
      spec.actual = light_estimate;
      spec.fe_estimate = 700;
      spec.llr_delay = 0;
      spec.not_before = 2000 + phase + uint64_t(i) * interval;
      bench.add_job(spec);
    }
  }
  bench.reset();
  bench.run_until_done(2000000);

  // a light job waits at most the rest of one flood decode and one earlier light decode
  uint64_t worst = 0;
  for (const auto& entry : bench.light_waits) worst = std::max(worst, entry);
  std::printf("  flood: longest wait of a light job from load to start %llu cycles\n", (unsigned long long)worst);
  bench.stats.expect(!bench.light_waits.empty(), bench.cycle(), "light jobs measured");
  bench.stats.expect(worst <= uint64_t(flood_estimate + light_estimate), bench.cycle(),
                     "light job waited beyond one flood decode and one light decode", long(worst));
  bench.stats.expect(bench.model_starts > 0, bench.cycle(), "flood start checks ran");
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the flood run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// a head at the iteration cap keeps its engine, and another queue's jobs use the other one
void test_head_cap(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  bench.ready_percent = 100;
  bench.model_checks = true;
  bench.decode_divisor = 1;
  for (int i = 0; i < 6; ++i) {
    JobSpec spec = plain(bench.rng(), 0);
    spec.estimate = i == 0 ? 31 * 366 : 8 * 366;
    spec.actual = i == 0 ? spec.estimate : 2 * 366;
    spec.llr_delay = 0;
    bench.add_job(spec);
  }
  for (int i = 0; i < 12; ++i) {
    JobSpec spec = plain(bench.rng(), 1);
    spec.estimate = 8 * 60;
    spec.actual = 3 * 60;
    spec.llr_delay = 0;
    spec.not_before = 200;
    bench.add_job(spec);
  }
  bench.reset();
  bench.run_until_done(400000);
  int head = bench.jobs[0][0].jid();
  uint64_t head_done = bench.done_at.count(head) ? bench.done_at[head] : 0;
  for (const JobSpec& spec : bench.jobs[1]) {
    uint64_t done = bench.done_at.count(spec.jid()) ? bench.done_at[spec.jid()] : ~uint64_t(0);
    bench.stats.expect(done < head_done, bench.cycle(), "queue 1 finished behind the head at the iteration cap",
                       long(done), long(head_done));
  }
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the head run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// a queue flushed while it holds loaded banks: those jobs run, the stored ones retire
void test_flush_loaded(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  bench.ready_percent = 100;
  bench.model_checks = true;
  bench.decode_divisor = 1;
  for (int q : {2, 4}) {
    for (int i = 0; i < 10; ++i) {
      JobSpec spec = plain(bench.rng(), q);
      spec.estimate = 3000;
      spec.actual = 2500;
      spec.llr_delay = 0;
      bench.add_job(spec);
    }
  }
  bench.reset();
  uint64_t limit = bench.cycle() + 200000;
  while (bench.cycle() < limit && !(bench.loaded_banks(2) > 0 && bench.stored(2) > 0)) bench.step();
  bench.stats.expect(bench.loaded_banks(2) > 0, bench.cycle(), "queue 2 holds a loaded bank before the flush");
  int loaded_before = bench.loaded_banks(2);
  bench.flush(1u << 2);
  bench.run_until_done(400000);
  int ok = 0;
  int flushed = 0;
  for (const Record& record : bench.registered[2]) {
    ok += record.status == kOk;
    flushed += record.status == kFlushed;
    if (record.status == kOk)
      bench.stats.expect(bench.done_at.count(record.jid) != 0, bench.cycle(), "dispatched job of the flushed queue ran");
  }
  std::printf("  flush with %d loaded banks: %d jobs ran, %d retired\n", loaded_before, ok, flushed);
  bench.stats.expect(flushed > 0 && ok >= loaded_before, bench.cycle(), "flush split", ok, flushed);
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the flush-loaded run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IONBF, 0);
  uint32_t seed = 1;
  bool early_stop_shares = false;
  for (int i = 1; i < argc; ++i) {
    std::sscanf(argv[i], "+seed=%u", &seed);
    if (std::string(argv[i]) == "+early_stop_shares") early_stop_shares = true;
  }
  Stats total;
  if (early_stop_shares) {
    // shares with decodes far below their estimates
    test_weights(seed + 6, total, Mix::kEarlyStop);
    std::printf("unit-sched early-stop shares%s: %llu checks, %llu mismatches\n", TB_INLINE ? "" : " (look-aside)",
                (unsigned long long)total.checks, (unsigned long long)total.mismatches);
    return (total.mismatches == 0 && total.checks > 0) ? 0 : 1;
  }
  test_weights(seed, total, Mix::kEngine);
  test_weights(seed + 1, total, Mix::kFrontEnd);
  test_weights(seed + 5, total, Mix::kPairedDone);
  // the rules with decodes far below their estimates; the shares are checked by the next target
  test_weights(seed + 6, total, Mix::kEarlyStop, false);
  test_weights(seed + 7, total, Mix::kWide);
  test_flood(seed + 8, total);
  test_head_cap(seed + 9, total);
  test_flush_loaded(seed + 10, total);
  test_mixed(seed + 2, total);
  test_flush(seed + 3, total);
  test_flush_gap(seed + 12, total);
  test_start_choice(seed + 4, total);
  test_tb_pair(seed + 11, total);
  std::printf("unit-sched%s: %llu checks, %llu mismatches\n", TB_INLINE ? "" : " (look-aside)",
              (unsigned long long)total.checks, (unsigned long long)total.mismatches);
  return (total.mismatches == 0 && total.checks > 0) ? 0 : 1;
}
