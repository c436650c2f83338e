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
constexpr long kBalanceMargin = 32768;
constexpr int kHistory = 64;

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

constexpr uint64_t kMismatchStop = 500;

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;

  void expect(bool ok, uint64_t cycle, const char* what, long a = 0, long b = 0) {
    ++checks;
    if (ok) return;
    if (mismatches < 20) std::printf("mismatch at cycle %llu: %s (%ld, %ld)\n", (unsigned long long)cycle, what, a, b);
    count_mismatch();
  }

  void mismatch(uint64_t cycle, const char* what, int queue, long expected, long seen) {
    ++checks;
    if (mismatches < 20)
      std::printf("mismatch at cycle %llu: %s, queue %d, expected %ld, seen %ld\n", (unsigned long long)cycle, what, queue,
                  expected, seen);
    count_mismatch();
  }

  void count_mismatch() {
    ++mismatches;
    // a run this far off is failed at once, so a deliberate fault costs no full run
    if (mismatches == kMismatchStop) {
      std::printf("stopped after %llu mismatches\n", (unsigned long long)mismatches);
      std::exit(1);
    }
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
  long rounds = 0;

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
      // a round credits every queue up to its cap, waiting or not
      ++rounds;
      for (int q = 0; q < kQueues; ++q) {
        long w = std::max(1, weight[q]);
        engine[q] = std::min(engine[q] + w * quantum, w * quantum + kBalanceMargin);
        fe[q] = std::min(fe[q] + w * fe_quantum, w * fe_quantum + kBalanceMargin);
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
  // off while the limits change: deficits are then checked against the limits alone
  bool deficit_rules = true;
  bool parser_fill = false;  // start choice, sparse mark and engine choice against the rules
  size_t llr_hold = 0;  // jobs every queue stores before the pool completes any LLRs
  int slot_hold = 0;  // the packer keeps a slot up to this many cycles longer
  uint64_t model_reservations = 0;
  uint64_t model_tight_reserve = 0;
  uint64_t model_last_slot = 0;
  uint64_t model_starts = 0;
  uint64_t model_engines = 0;
  uint64_t model_rounds = 0;
  uint64_t model_fe_changes = 0;
  uint64_t model_rule3 = 0;
  uint64_t model_rule3_sparse = 0;
  uint64_t model_orders = 0;
  uint64_t model_idle_faults = 0;
  int idle_limit = 96;
  long deficit(int q) const { return de_[q]; }
  int held(int q) const { return held_[q]; }
  long fe_deficit(int q) const { return df_[q]; }

  // New quanta from the next cycle. The limits follow within three cycles and the deficits one
  // cycle later, so from the fifth cycle on both deficits lie within the new limits.
  void change_quanta(long engine, long front_end) {
    for (int q = 0; q < kQueues; ++q) {
      settle_cap_[q] = std::max(cap(q), long(std::max(1, weight[q])) * engine + kBalanceMargin);
      settle_fe_cap_[q] = std::max(fe_cap(q), long(std::max(1, weight[q])) * front_end + kBalanceMargin);
    }
    quantum = engine;
    fe_quantum = front_end;
    limits_from_ = cycle_ + 5;
  }

  // the HARQ response of queue q is pending and not yet presented
  bool harq_waiting(int q) const { return harq_pending_ && harq_jid_ / kSlots == q && harq_at_ >= cycle_; }
  int harq_job() const { return harq_jid_; }
  // present the pending HARQ response this many cycles from now
  void harq_after(int cycles) { harq_at_ = cycle_ + uint64_t(cycles); }

  // where the engine deficit of each queue went, as explained on deficit_o
  struct Ledger {
    long rounds = 0;
    long charged = 0;
    long corrected = 0;
    long capped = 0;
    long forgiven = 0;
    long zeroed = 0;
    long fe_zeroed = 0;
  };
  Ledger ledger[kQueues];
  std::map<int, uint64_t> done_at;
  std::vector<uint64_t> light_waits;  // load to start of jobs of queues other than 0

  struct Decode {
    int queue;
    int engine;
    uint64_t start;
    uint64_t done;
  };
  std::vector<Decode> decodes;

  // engine cycles of every queue inside a window, decodes cut at its ends
  void window_cycles(uint64_t first, uint64_t last, double used[kQueues], double busy[kEngines]) const {
    for (int q = 0; q < kQueues; ++q) used[q] = 0;
    for (int e = 0; e < kEngines; ++e) busy[e] = 0;
    auto add = [&](int q, int e, uint64_t start, uint64_t done) {
      uint64_t from = std::max(start, first);
      uint64_t to = std::min(done, last);
      if (to <= from) return;
      used[q] += double(to - from);
      busy[e] += double(to - from);
    };
    for (const Decode& decode : decodes) add(decode.queue, decode.engine, decode.start, decode.done);
    for (int e = 0; e < kEngines; ++e)
      if (decode_left_[e] > 0) add(decode_jid_[e] / kSlots, e, started_at.at(decode_jid_[e]), cycle_);
  }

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
    check_reservation(record.jid, queue);
  }

  // The slot limit and the reserve of the decision cycle, with the slots held and free as the
  // scheduler saw them then. Slots returned since the decision are counted back.
  void check_reservation(int jid, int queue) {
    auto seen = harq_seen_.find(jid);
    stats.expect(seen != harq_seen_.end() && seen->second >= 3, cycle_, "reservation without a decision cycle", jid);
    if (seen == harq_seen_.end() || seen->second < 3) return;
    const uint64_t t = seen->second - 3;
    const Config& config = config_at(t);
    int held[kQueues];
    int free_slots = 0;
    for (int q = 0; q < kQueues; ++q) held[q] = held_[q];
    for (int s = 0; s < kOutSlots; ++s) free_slots += slot_owner_[s] < 0;
    for (const auto& [at, owner] : slot_returns_) {
      if (at < t) continue;
      --free_slots;
      if (owner >= 0) ++held[owner];
    }
    int needy = 0;
    for (int q = 0; q < kQueues; ++q) needy += q != queue && (config.enables >> q & 1) && held[q] == 0;
    ++model_reservations;
    model_tight_reserve += free_slots == needy + 1;
    model_last_slot += held[queue] + 1 == config.limit[queue];
    if (config.limit[queue] == 0) {
      stats.mismatch(t, "slot taken by a queue whose slot limit is zero", queue, 0, held[queue] + 1);
    } else if (held[queue] >= config.limit[queue]) {
      stats.mismatch(t, "slot taken above the slot limit of the decision cycle", queue, config.limit[queue],
                     held[queue] + 1);
    }
    if (free_slots <= needy)
      stats.mismatch(t, "slot taken from the reserve of the enabled queues of the decision cycle", queue, needy + 1,
                     free_slots);
    while (!slot_returns_.empty() && slot_returns_.front().first < t) slot_returns_.pop_front();
    while (config_log_.size() > 1 && config_log_[1].from + 1 < t) config_log_.pop_front();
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

  // slot limits and enables as driven, from the cycle of each change
  struct Config {
    uint64_t from = 0;
    int limit[kQueues] = {};
    uint32_t enables = 0;
    bool same(const Config& other) const {
      return enables == other.enables && std::equal(limit, limit + kQueues, other.limit);
    }
  };

  const Config& config_at(uint64_t c) const {
    for (auto it = config_log_.rbegin(); it != config_log_.rend(); ++it)
      if (it->from <= c) return *it;
    return config_log_.front();
  }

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

  // Deficit rules. deficit_o and fe_deficit_o show De and Df of every queue, so each change
  // must be a charge, a correction (De only), a round, a limit or the zeroing of an inactive
  // queue. Rounds and dispatches are then judged against the rules.
  struct DeficitEvent {
    int jid = 0;
    bool charge = false;
    uint64_t first = 0;
    uint64_t last = 0;
    std::vector<long> values;
    long fe = 0;
    bool hidden = false;  // the deficits sat at a limit it pushes toward in some cycle of its window
  };

  struct Snapshot {
    uint64_t cycle = kNever;
    long de[kQueues] = {};
    long df[kQueues] = {};
    uint32_t eligible = 0;
    uint32_t ready = 0;  // eligible and surely admissible on either engine
    uint32_t active = 0;
    int limit[kQueues] = {};
    bool spare[kEngines] = {};
    bool busy[kEngines] = {};
    bool deciding = false;
  };

  long credit(int q) const { return long(std::max(1, weight[q])) * quantum; }
  long fe_credit(int q) const { return long(std::max(1, weight[q])) * fe_quantum; }
  long cap(int q) const { return credit(q) + kBalanceMargin; }
  long fe_cap(int q) const { return fe_credit(q) + kBalanceMargin; }

  const Snapshot* at(uint64_t c) const {
    const Snapshot& snap = history_[c % kHistory];
    return snap.cycle == c ? &snap : nullptr;
  }
  bool entitled(const Snapshot& snap, int q) const { return snap.de[q] >= 0 && snap.df[q] >= 0; }

  // every cycle of [first, last] satisfies the test; false when the history is short
  template <class Test>
  bool throughout(uint64_t first, uint64_t last, Test test) const {
    if (first > last || last >= cycle_ + 1) return false;
    for (uint64_t c = first; c <= last; ++c) {
      const Snapshot* snap = at(c);
      if (snap == nullptr || !test(*snap)) return false;
    }
    return true;
  }

  // A correction that leaves no trace may already be applied, so it does not keep its queue
  // active.
  bool is_active(int q) const {
    if (stored(q) > 0) return true;
    for (const DeficitEvent& event : deficit_events_[q])
      if (!event.charge && !event.hidden) return true;
    for (int e = 0; e < kEngines; ++e)
      for (int b = 0; b < kBanks; ++b)
        if (bank_owner_[e][b] == q &&
            (bank_[e][b] == Bank::kResv || bank_[e][b] == Bank::kLoaded || bank_[e][b] == Bank::kDecode))
          return true;
    return false;
  }

  bool head_eligible(int q) const {
    size_t n = registered[q].size();
    if (n >= next_submit[q] || n >= jobs[q].size()) return false;
    if (deciding_jid_ >= 0 && deciding_jid_ / kSlots == q) return false;
    if (flush_expected && (flush_mask >> q & 1)) return false;
    const JobSpec& spec = jobs[q][n];
    if (spec.status != kOk || spec.llr != Llr::kGood) return false;
    if (accepted_at_[q].size() <= n || accepted_at_[q][n] + 4 > cycle_) return false;
    auto sent = llr_sent_.find(spec.jid());
    return sent != llr_sent_.end() && sent->second + 2 <= cycle_;
  }

  bool holds_spare(int q, int e) const {
    for (int b = 0; b < kBanks; ++b)
      if (bank_owner_[e][b] == q && (bank_[e][b] == Bank::kResv || bank_[e][b] == Bank::kLoaded)) return true;
    return false;
  }
  bool has_free(int e) const {
    for (int b = 0; b < kBanks; ++b)
      if (bank_[e][b] == Bank::kFree) return true;
    return false;
  }
  bool slot_allowed(int q) const {
    if (held_[q] >= slot_limit[q]) return false;
    int free_slots = 0;
    for (int s = 0; s < kOutSlots; ++s) free_slots += slot_owner_[s] < 0;
    int needy = 0;
    for (int o = 0; o < kQueues; ++o) needy += o != q && enable[o] && held_[o] == 0;
    return free_slots > needy;
  }
  bool can_place(int q, int e) const { return has_free(e) && !holds_spare(q, e); }

  // scaled estimates of the banks that start ahead of a job that is not sparse, a lower bound
  // of the engine's start time
  long queued_estimate(int e) const {
    long total = 0;
    for (int b = 0; b < kBanks; ++b) {
      if (bank_[e][b] != Bank::kResv && bank_[e][b] != Bank::kLoaded) continue;
      for (const auto& [jid, record] : dispatched_) {
        if (record.engine != e || record.bank != b) continue;
        auto charged = charged_.find(jid);
        if (charged != charged_.end()) total += charged->second.front();
      }
    }
    return total;
  }
  long pending_loads() const {
    long total = 0;
    for (int jid : front_end_) {
      auto found = dispatched_.find(jid);
      if (found != dispatched_.end()) total += jobs[found->second.tag >> 24][found->second.tag & 0xffffff].fe_estimate;
    }
    return total;
  }

  std::vector<int> scales_between(int q, uint64_t first, uint64_t last) const {
    std::set<int> seen;
    int scale = 0;
    for (const auto& [when, value] : scale_log_[q]) {
      if (when <= first) scale = value;
    }
    seen.insert(scale);
    for (const auto& [when, value] : scale_log_[q])
      if (when > first && when <= last) seen.insert(value);
    return std::vector<int>(seen.begin(), seen.end());
  }

  uint64_t req_cycle(int jid) const {
    auto found = harq_seen_.find(jid);
    return found == harq_seen_.end() ? cycle_ : found->second;
  }

  void add_charge(int jid, const JobSpec& spec) {
    DeficitEvent event;
    event.jid = jid;
    event.charge = true;
    event.first = cycle_ + 1;
    event.last = cycle_ + 5;
    event.fe = spec.fe_estimate;
    uint64_t decided = req_cycle(jid) > 8 ? req_cycle(jid) - 8 : 0;
    for (int scale : scales_between(spec.queue, decided, cycle_)) {
      long value = -long(spec.estimate >> scale);
      if (std::find(event.values.begin(), event.values.end(), value) == event.values.end())
        event.values.push_back(value);
    }
    if (!deficit_rules) {
      charged_[jid] = {-event.values.front()};
      return;
    }
    deficit_events_[spec.queue].push_back(event);
  }

  void add_correction(int jid, long cycles) {
    auto charged = charged_.find(jid);
    stats.expect(charged != charged_.end(), cycle_, "decode done before its charge reached the deficit", jid);
    if (charged == charged_.end() || !deficit_rules) return;
    DeficitEvent event;
    event.jid = jid;
    event.first = cycle_ + 1;
    event.last = cycle_ + 7;
    for (long value : charged->second) event.values.push_back(value - cycles);
    deficit_events_[jid / kSlots].push_back(event);
  }

  // Df after the charges of a pick and an optional round
  long fe_outcome(int q, long before, const std::vector<std::pair<size_t, long>>& pick, bool round) const {
    long sum = 0;
    for (const auto& [index, value] : pick) sum += deficit_events_[q][index].fe;
    const long limit = fe_cap(q);
    return std::max(-limit, std::min(before - sum + (round ? fe_credit(q) : 0), limit));
  }

  // The subset of pending events, values and round that turn De from before into after, and
  // with fe set Df from fe_before into fe_after as well. A charge reaches both in one cycle.
  bool explain(int q, long before, long after, long fe_before, long fe_after, bool fe, bool round, bool may_zero,
               std::vector<std::pair<size_t, long>>& used) {
    charge_alternatives_[q].clear();
    std::vector<size_t> open;
    for (size_t i = 0; i < deficit_events_[q].size() && open.size() < 5; ++i) {
      const DeficitEvent& event = deficit_events_[q][i];
      if (event.first <= cycle_ && cycle_ <= event.last) open.push_back(i);
    }
    const long limit = cap(q);
    auto clip = [&](long value) { return std::max(-limit, std::min(value, limit)); };
    for (uint32_t mask = 0; mask < (1u << open.size()); ++mask) {
      std::vector<size_t> chosen;
      size_t combos = 1;
      for (size_t i = 0; i < open.size(); ++i)
        if (mask >> i & 1) {
          chosen.push_back(open[i]);
          combos *= deficit_events_[q][open[i]].values.size();
        }
      for (size_t combo = 0; combo < combos; ++combo) {
        long sum = 0;
        size_t rest = combo;
        std::vector<std::pair<size_t, long>> pick;
        for (size_t index : chosen) {
          const std::vector<long>& values = deficit_events_[q][index].values;
          long value = values[rest % values.size()];
          rest /= values.size();
          sum += value;
          pick.push_back({index, value});
        }
        // a round may meet a correction, never a charge
        bool charged = false;
        for (const auto& [index, value] : pick) charged |= deficit_events_[q][index].charge;
        if (round && charged) continue;
        std::vector<long> outcomes;
        outcomes.push_back(clip(before + sum + (round ? credit(q) : 0)));
        if (may_zero) {
          size_t count = outcomes.size();
          for (size_t i = 0; i < count; ++i) outcomes.push_back(std::min(outcomes[i], 0L));
        }
        if (std::find(outcomes.begin(), outcomes.end(), after) == outcomes.end()) continue;
        long fe_value = fe_outcome(q, fe_before, pick, round);
        bool fe_fits = fe_after == fe_value || (may_zero && fe_after == std::min(fe_value, 0L));
        if (!fe || fe_fits) {
          used = pick;
          // a charge pressed against a limit hides its scale: every value of it that gives the
          // same clipped deficit may have been charged, and its correction may use any of them
          const long credit_now = round ? credit(q) : 0;
          for (const auto& [index, value] : pick) {
            const DeficitEvent& event = deficit_events_[q][index];
            if (!event.charge) continue;
            std::vector<long>& alternatives = charge_alternatives_[q][event.jid];
            alternatives.clear();
            for (long other : event.values) {
              if (clip(before + sum - value + other + credit_now) == clip(before + sum + credit_now)) {
                alternatives.push_back(-other);
              }
            }
          }
          return true;
        }
      }
    }
    return false;
  }

  void book(int q, const std::vector<std::pair<size_t, long>>& used, bool round, long after, long fe_after) {
    Ledger& entry = ledger[q];
    entry.fe_zeroed += fe_outcome(q, df_[q], used, round) - fe_after;
    long raw = de_[q] + (round ? credit(q) : 0);
    for (const auto& [index, value] : used) {
      raw += value;
      if (deficit_events_[q][index].charge) {
        entry.charged -= value;
      } else {
        entry.corrected += value;
      }
    }
    long clipped = std::max(-cap(q), std::min(raw, cap(q)));
    entry.rounds += round;
    entry.capped += std::max(0L, raw - clipped);
    entry.forgiven += std::max(0L, clipped - raw);
    entry.zeroed += clipped - after;
  }

  void apply_used(int q, const std::vector<std::pair<size_t, long>>& used) {
    std::vector<size_t> drop;
    for (const auto& [index, value] : used) {
      DeficitEvent& event = deficit_events_[q][index];
      if (event.charge) {
        auto alternatives = charge_alternatives_[q].find(event.jid);
        if (alternatives != charge_alternatives_[q].end() && !alternatives->second.empty()) {
          charged_[event.jid] = alternatives->second;
        } else {
          charged_[event.jid] = {-value};
        }
      }
      drop.push_back(index);
    }
    std::sort(drop.rbegin(), drop.rend());
    for (size_t index : drop) deficit_events_[q].erase(deficit_events_[q].begin() + long(index));
  }

  void watch_deficits() {
    long now[kQueues];
    long fe_now[kQueues];
    for (int q = 0; q < kQueues; ++q) {
      now[q] = long(int32_t(dut_->deficit_o[q]));
      fe_now[q] = long(int32_t(dut_->fe_deficit_o[q]));
    }
    if (!deficits_seen_) {
      deficits_seen_ = true;
      for (int q = 0; q < kQueues; ++q) {
        stats.expect(now[q] == 0, cycle_, "deficit zero after reset", q, now[q]);
        stats.expect(fe_now[q] == 0, cycle_, "front-end deficit zero after reset", q, fe_now[q]);
        de_[q] = now[q];
        df_[q] = fe_now[q];
      }
    }

    if (!deficit_rules) {
      watch_limits(now, fe_now);
      record_snapshot(now, fe_now);
      return;
    }

    // activity and the zeroing it allows
    bool may_zero[kQueues];
    for (int q = 0; q < kQueues; ++q) {
      bool active = is_active(q);
      if (active) last_active_[q] = cycle_;
      may_zero[q] = !active;
      // the doc leaves open whether a head under retirement is still stored
      size_t head = registered[q].size();
      if (stored(q) == 1 && head < jobs[q].size() && (expected_status(jobs[q][head]) != kOk || (flush_expected && (flush_mask >> q & 1))))
        may_zero[q] = true;
      for (uint64_t c = cycle_ >= 5 ? cycle_ - 5 : 0; c < cycle_; ++c) {
        const Snapshot* snap = at(c);
        if (snap != nullptr && !(snap->active >> q & 1)) may_zero[q] = true;
      }
    }

    // explain both deficits without a round, else with one
    bool changed = false;
    bool round_seen = false;
    long charge_seen[kQueues] = {};
    for (int q = 0; q < kQueues; ++q) changed |= now[q] != de_[q] || fe_now[q] != df_[q];
    if (changed) {
      std::vector<std::pair<size_t, long>> used[kQueues];
      bool round = false;
      bool fits = true;
      for (int q = 0; q < kQueues && fits; ++q)
        fits = explain(q, de_[q], now[q], df_[q], fe_now[q], true, false, may_zero[q], used[q]);
      if (!fits) {
        round = true;
        fits = true;
        for (int q = 0; q < kQueues && fits; ++q)
          fits = explain(q, de_[q], now[q], df_[q], fe_now[q], true, true, may_zero[q], used[q]);
      }
      if (!fits) {
        report_deficits(now, fe_now, may_zero);
      } else {
        for (int q = 0; q < kQueues; ++q) {
          for (const auto& [index, value] : used[q])
            if (deficit_events_[q][index].charge) charge_seen[q] += value;
          book(q, used[q], round, now[q], fe_now[q]);
          apply_used(q, used[q]);
          model_fe_changes += fe_now[q] != df_[q];
        }
        round_seen = round;
        if (round) {
          ++model_rounds;
          idle_run_[0] = idle_run_[1] = 0;
          check_round();
        }
      }
    }
    for (int q = 0; q < kQueues; ++q) {
      const long before = de_[q];
      de_[q] = now[q];
      df_[q] = fe_now[q];
      stats.expect(now[q] <= cap(q), cycle_, "balance above its cap", q, now[q]);
      stats.expect(fe_now[q] <= fe_cap(q) && fe_now[q] >= -fe_cap(q), cycle_, "front-end balance outside its limits", q,
                   fe_now[q]);
      if (last_active_[q] + 2 < cycle_) {
        positive_idle_[q] = now[q] > 0 ? positive_idle_[q] + 1 : 0;
        fe_positive_idle_[q] = fe_now[q] > 0 ? fe_positive_idle_[q] + 1 : 0;
        stats.expect(positive_idle_[q] <= 3, cycle_, "inactive queue kept a positive balance", q, now[q]);
        stats.expect(fe_positive_idle_[q] <= 3, cycle_, "inactive queue kept a positive front-end balance", q,
                     fe_now[q]);
      } else {
        positive_idle_[q] = 0;
        fe_positive_idle_[q] = 0;
      }
      // An event that leaves no trace is zero or pressed against a limit. It is dropped only when
      // its window ends, because it may still arrive after the deficit has left the limit.
      for (size_t i = 0; i < deficit_events_[q].size(); ++i) {
        DeficitEvent& event = deficit_events_[q][i];
        if (event.first > cycle_) continue;
        bool all_zero = true;
        bool all_up = true;
        bool all_down = true;
        bool some_pinned = false;
        for (long value : event.values) {
          all_zero &= value == 0;
          all_up &= value > 0;
          all_down &= value < 0;
          some_pinned |= value == 0 || (value > 0 && now[q] >= cap(q)) || (value < 0 && now[q] <= -cap(q));
        }
        bool fe_unseen = event.fe == 0 || fe_now[q] <= -fe_cap(q);
        bool pinned = all_zero || (all_up && now[q] >= cap(q)) || (all_down && now[q] <= -cap(q));
        // The scale of a charge taken at a limit is unknown, so its correction may have either
        // sign, and the value that left no trace may be the one applied.
        pinned |= !event.charge && some_pinned;
        // a credit to an inactive queue is zeroed in the cycle after
        pinned |= !event.charge && all_up && now[q] == 0 && may_zero[q];
        // a correction summed with a round whose credit still reaches the upper limit
        bool absorbed = !event.charge && round_seen && now[q] >= cap(q);
        for (long value : event.values) absorbed &= before + value + credit(q) >= cap(q);
        pinned |= absorbed;
        // a correction summed with a charge that still reaches the lower limit
        bool sunk = !event.charge && charge_seen[q] < 0 && now[q] <= -cap(q);
        for (long value : event.values) sunk &= before + value + charge_seen[q] <= -cap(q);
        pinned |= sunk;
        event.hidden |= fe_unseen && pinned;
        if (event.last >= cycle_) continue;
        stats.expect(event.hidden, cycle_, event.charge ? "charge never reached the deficit" : "correction never reached the deficit",
                     event.jid, event.values.front());
        if (event.hidden) {
          long value = event.values.front();
          Ledger& entry = ledger[q];
          if (event.charge) {
            entry.charged -= value;
            entry.forgiven -= value;
          } else {
            entry.corrected += value;
            if (value > 0 && now[q] == 0) {
              entry.zeroed += value;
            } else if (now[q] > 0) {
              entry.capped += value;
            } else {
              entry.forgiven -= value;
            }
          }
        }
        if (event.charge) {
          std::vector<long> nominal;
          for (long value : event.values) nominal.push_back(-value);
          charged_[event.jid] = nominal;
        }
        deficit_events_[q].erase(deficit_events_[q].begin() + long(i--));
      }
    }

    record_snapshot(now, fe_now);
  }

  void watch_limits(const long* now, const long* fe_now) {
    bool settled = cycle_ >= limits_from_;
    for (int q = 0; q < kQueues; ++q) {
      long limit = settled ? cap(q) : settle_cap_[q];
      long fe_limit = settled ? fe_cap(q) : settle_fe_cap_[q];
      stats.expect(now[q] <= limit && now[q] >= -limit, cycle_, "balance outside its limits", q, now[q]);
      stats.expect(fe_now[q] <= fe_limit && fe_now[q] >= -fe_limit, cycle_, "front-end balance outside its limits", q,
                   fe_now[q]);
      de_[q] = now[q];
      df_[q] = fe_now[q];
    }
  }

  // this cycle as the rules see it
  void record_snapshot(const long* now, const long* fe_now) {
    Snapshot& snap = history_[cycle_ % kHistory];
    snap = Snapshot();
    snap.cycle = cycle_;
    snap.deciding = deciding_jid_ >= 0;
    // admission is withheld in the cycle of a change of the queue's slot limit or of any enable
    const Config& before = config_at(cycle_ - 1);
    const Config& config = config_at(cycle_);
    for (int q = 0; q < kQueues; ++q) {
      snap.de[q] = now[q];
      snap.df[q] = fe_now[q];
      snap.limit[q] = config.limit[q];
      if (is_active(q)) snap.active |= 1u << q;
      if (!head_eligible(q)) continue;
      snap.eligible |= 1u << q;
      bool withheld = config.limit[q] != before.limit[q] || config.enables != before.enables;
      if (!withheld && slot_allowed(q) && can_place(q, 0) && can_place(q, 1)) snap.ready |= 1u << q;
    }
    for (int e = 0; e < kEngines; ++e) {
      snap.busy[e] = decode_left_[e] > 0;
      for (int b = 0; b < kBanks; ++b) snap.spare[e] |= bank_[e][b] == Bank::kResv || bank_[e][b] == Bank::kLoaded;
    }
    check_idle_engines();
  }

  // A change that no rule explains. The round is taken as the one under which more queues fit.
  // A queue whose De fits but whose Df does not is reported with the Df that its De implies.
  void report_deficits(const long* now, const long* fe_now, const bool* may_zero) {
    int fitting[2] = {};
    for (int round = 0; round < 2; ++round)
      for (int q = 0; q < kQueues; ++q) {
        std::vector<std::pair<size_t, long>> scratch;
        fitting[round] += explain(q, de_[q], now[q], df_[q], fe_now[q], true, round, may_zero[q], scratch);
      }
    bool round = fitting[1] > fitting[0];
    for (int q = 0; q < kQueues; ++q) {
      std::vector<std::pair<size_t, long>> pick;
      if (explain(q, de_[q], now[q], df_[q], fe_now[q], true, round, may_zero[q], pick)) continue;
      if (explain(q, de_[q], now[q], df_[q], fe_now[q], false, round, may_zero[q], pick)) {
        long want = fe_outcome(q, df_[q], pick, round);
        stats.mismatch(cycle_, round ? "Df change against the rules, with a round" : "Df change against the rules", q, want,
                       fe_now[q]);
      } else {
        stats.expect(false, cycle_, "deficit change that no rule explains", q, now[q] - de_[q]);
      }
      if (getenv("TB_DEBUG")) dump_deficits(q, now);
    }
  }

  void dump_deficits(int q, const long* now) const {
    std::printf("  queue %d: De %ld to %ld, active %d, stored %d\n", q, de_[q], now[q], is_active(q), stored(q));
    for (const DeficitEvent& event : deficit_events_[q])
      std::printf("   %s of job %d in cycles %llu to %llu: %ld\n", event.charge ? "charge" : "correction", event.jid,
                  (unsigned long long)event.first, (unsigned long long)event.last, event.values.front());
    for (int other = 0; other < kQueues; ++other)
      std::printf("   queue %d: De %ld, Df %ld, eligible %d\n", other, now[other], df_[other], head_eligible(other));
  }

  // rule 2: a round only while no queue is holding and some eligible queue is short of credit
  void check_round() {
    if (cycle_ < 12) return;
    for (int q = 0; q < kQueues; ++q) {
      bool held = throughout(cycle_ - 9, cycle_ - 2, [&](const Snapshot& snap) {
        return !snap.deciding && (snap.eligible >> q & 1) && entitled(snap, q) && snap.limit[q] > 0;
      });
      stats.expect(!held, cycle_, "round added while a queue was holding", q, de_[q]);
      if (held && getenv("TB_DEBUG")) dump_deficits(q, de_);
    }
    bool wanted = false;
    for (uint64_t c = cycle_ - 9; c < cycle_; ++c) {
      const Snapshot* snap = at(c);
      if (snap == nullptr) continue;
      for (int q = 0; q < kQueues; ++q) wanted |= (snap->eligible >> q & 1) && !entitled(*snap, q);
    }
    stats.expect(wanted, cycle_, "round added with no eligible queue short of credit");
  }

  // rules 1 and 3 at a dispatch
  void check_dispatch(const Record& record, int q) {
    uint64_t request = req_cycle(record.jid);
    if (request < 16) return;
    uint64_t first = request - 7;
    uint64_t last = request - 3;
    bool credit_held = throughout(first, last, [&](const Snapshot& snap) { return entitled(snap, q); });
    bool no_credit = throughout(first, last, [&](const Snapshot& snap) { return !entitled(snap, q); });
    if (no_credit) {
      ++model_rule3;
      bool short_of_work = throughout(request - 9, request - 4, [&](const Snapshot& snap) { return !snap.spare[record.engine]; });
      bool near = false;
      for (uint64_t c = first - 1; c <= last; ++c) {
        const Snapshot* snap = at(c);
        near |= snap != nullptr && snap->de[q] >= -credit(q) && snap->df[q] >= -fe_credit(q);
      }
      bool sparse = sparse_at(q, registered[q].size(), request - 3) != 0;
      if (!short_of_work) ++model_rule3_sparse;
      stats.expect(short_of_work || (sparse && near), cycle_,
                   "dispatch without credit to an engine that was not short of work, and not of a sparse job near credit",
                   q, record.engine);
      bool holding = false;
      for (uint64_t c = first; c <= last; ++c) {
        const Snapshot* snap = at(c);
        for (int other = 0; other < kQueues && snap != nullptr; ++other)
          holding |= other != q && (snap->eligible >> other & 1) && entitled(*snap, other) && snap->limit[other] > 0;
      }
      stats.expect(holding, cycle_, "dispatch without credit while no queue was holding", q);
    }
    if (!credit_held && !no_credit) return;
    ++model_orders;
    for (int other = 0; other < kQueues; ++other) {
      if (other == q) continue;
      bool better = throughout(first, last, [&](const Snapshot& snap) {
        if (!(snap.ready >> other & 1) || !entitled(snap, other)) return false;
        if (no_credit) return true;
        // ratios within the logarithm's resolution may go either way
        double mine = double(std::max(0L, snap.de[q])) / double(credit(q));
        double theirs = double(snap.de[other]) / double(credit(other));
        return snap.de[other] >= 256 && theirs > 1.15 * mine;
      });
      stats.expect(!better, cycle_,
                   no_credit ? "dispatch without credit while a ready queue held credit"
                             : "dispatch of a smaller deficit per credit than a ready queue held",
                   q, other);
    }
  }

  // an engine with no decode and nothing reserved or loaded while a queue could fill it
  void check_idle_engines() {
    const Snapshot* snap = at(cycle_);
    for (int e = 0; e < kEngines; ++e) {
      bool empty = !snap->busy[e] && !snap->spare[e];
      bool fillable = false;
      for (int q = 0; q < kQueues && empty; ++q) {
        if (!(snap->eligible >> q & 1) || !slot_allowed(q) || !can_place(q, e) || stored(q) < 2) continue;
        int other = 1 - e;
        bool other_empty = !snap->busy[other] && !snap->spare[other];
        long load = pending_loads() + jobs[q][registered[q].size()].fe_estimate;
        if (!can_place(q, other) || other_empty || queued_estimate(other) > load + 32) fillable = true;
      }
      idle_run_[e] = empty && fillable ? idle_run_[e] + 1 : 0;
      if (idle_run_[e] == idle_limit) {
        ++model_idle_faults;
        stats.expect(false, cycle_, "engine empty while a ready queue could fill it", e, idle_limit);
      }
    }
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
    Config config;
    config.from = cycle_;
    std::copy(slot_limit, slot_limit + kQueues, config.limit);
    config.enables = enables;
    if (config_log_.empty() || !config_log_.back().same(config)) config_log_.push_back(config);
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
    if (!pool_open_) {
      pool_open_ = true;
      for (int q = 0; q < kQueues; ++q) pool_open_ &= next_submit[q] >= std::min(jobs[q].size(), llr_hold);
    }
    for (size_t i = 0; i < pool_done_.size() && pool_open_; ++i) {
      if (pool_done_[i].at <= cycle_) {
        dut_->llr_done_valid_i = 1;
        dut_->llr_done_jid_i = pool_done_[i].jid;
        dut_->llr_done_count_i = pool_done_[i].count;
        dut_->llr_done_error_i = pool_done_[i].error;
        llr_sent_[pool_done_[i].jid] = cycle_;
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
      int q = harq_jid_ / kSlots;
      if (!harq_geom_ && registered[q].size() < jobs[q].size()) add_charge(harq_jid_, jobs[q][registered[q].size()]);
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
          decodes.push_back({decode_jid_[e] / kSlots, e, started_at[decode_jid_[e]], cycle_});
          placed_done(decode_jid_[e], cycle_);
          // the scale reaches the estimate of a decision four cycles later
          scale_log_[decode_jid_[e] / kSlots].push_back(
              {cycle_ + 4, scale_from(job_for(decode_jid_[e]).estimate, decode_cycles_[e])});
          done_valid |= 1u << e;
          done_bank |= uint32_t(decode_bank_[e]) << (2 * e);
          done_cycles[e] = uint32_t(decode_cycles_[e]);
          add_correction(decode_jid_[e], decode_cycles_[e]);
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
        uint64_t kept = uint64_t(percent() % 30);
        if (slot_hold > 0) kept += uint64_t(std::uniform_int_distribution<int>(0, slot_hold)(rng_));
        slot_free_queue_.push_back({cycle_ + kept, dispatched_[readouts_[e].front().jid].slot});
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
      slot_returns_.push_back({cycle_, slot_owner_[slot]});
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
    watch_deficits();
    if (dut_->harq_req_valid_o && deciding_jid_ < 0) {
      deciding_jid_ = int(dut_->harq_req_jid_o);
      harq_seen_[deciding_jid_] = cycle_;
    }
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
      harq_jid_ = jid;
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
        if (record.status == kErrHarqGeom && harq_seen_.count(record.jid)) check_reservation(record.jid, q);
        if (record.status == kOk) {
          check_rules_for(record, q);
          check_dispatch(record, q);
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
      llr_sent_.erase(record.jid);
      harq_seen_.erase(record.jid);
      if (deciding_jid_ == record.jid) deciding_jid_ = -1;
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
  bool pool_open_ = false;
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
  std::deque<std::pair<uint64_t, int>> slot_returns_;  // cycle driven and owner of every returned slot
  std::deque<Config> config_log_;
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
  bool deficits_seen_ = false;
  long de_[kQueues] = {};
  long df_[kQueues] = {};
  std::vector<DeficitEvent> deficit_events_[kQueues];
  std::map<int, std::vector<long>> charged_;
  // charge values of the last explained change of each queue, by job
  std::map<int, std::vector<long>> charge_alternatives_[kQueues];
  std::map<int, uint64_t> harq_seen_;
  std::map<int, uint64_t> llr_sent_;
  int deciding_jid_ = -1;
  int harq_jid_ = -1;
  uint64_t last_active_[kQueues] = {};
  int positive_idle_[kQueues] = {};
  int fe_positive_idle_[kQueues] = {};
  int idle_run_[kEngines] = {};
  Snapshot history_[kHistory];
  uint64_t limits_from_ = 0;
  long settle_cap_[kQueues] = {};
  long settle_fe_cap_[kQueues] = {};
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
  // The reference has every queue waiting from the start, but a queue that stores no job is not
  // active and loses the credit of a round. No job is eligible until every queue stores one.
  bench.llr_hold = 1;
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
  for (int q = 0; q < active; ++q) {
    bench.stats.expect(bench.ledger[q].zeroed == 0, bench.cycle(), "balance of a waiting queue set to zero", q,
                       bench.ledger[q].zeroed);
    bench.stats.expect(bench.ledger[q].fe_zeroed == 0, bench.cycle(), "front-end balance of a waiting queue set to zero",
                       q, bench.ledger[q].fe_zeroed);
  }
  if (getenv("TB_DEBUG")) {
    std::printf("  window ends at cycle %llu\n", (unsigned long long)bench.cycle());
    for (int q = 0; q < active; ++q) {
      const Bench::Ledger& entry = bench.ledger[q];
      std::printf("  queue %d: rounds %ld, charged %ld, corrected %ld, capped %ld, forgiven %ld, zeroed %ld (Df %ld),"
                  " De %ld, Df %ld\n",
                  q, entry.rounds, entry.charged, entry.corrected, entry.capped, entry.forgiven, entry.zeroed,
                  entry.fe_zeroed, bench.deficit(q), bench.fe_deficit(q));
    }
  }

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
    if (getenv("TB_DEBUG") && i + 1 == window) {
      std::printf("  reference: %ld rounds, De", reference.rounds);
      for (int other = 0; other < active; ++other) std::printf(" %ld", reference.engine[other]);
      std::printf("\n");
    }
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
  std::printf("  rule checks: %llu engine choices, %llu starts, %llu rounds, %llu changes of Df, %llu dispatches without credit\n",
              (unsigned long long)bench.model_engines, (unsigned long long)bench.model_starts,
              (unsigned long long)bench.model_rounds, (unsigned long long)bench.model_fe_changes,
              (unsigned long long)bench.model_rule3);
  bench.stats.expect(bench.model_starts > 0 && bench.model_engines > 0 && bench.model_fe_changes > 0, bench.cycle(),
                     "rule checks ran");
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
  bench.weight[2] = 8;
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
  while (bench.cycle() < limit && !(bench.loaded_banks(2) > 0 && bench.stored(2) > 0 && bench.deficit(2) > 0)) bench.step();
  bench.stats.expect(bench.loaded_banks(2) > 0, bench.cycle(), "queue 2 holds a loaded bank before the flush");
  int loaded_before = bench.loaded_banks(2);
  long balance = bench.deficit(2);
  bench.flush(1u << 2);
  bench.run_until_done(400000);
  std::printf("  flushed queue: balance %ld at the flush, %ld at the end\n", balance, bench.deficit(2));
  bench.stats.expect(balance > 0, bench.cycle(), "flushed queue held no credit", balance);
  bench.stats.expect(bench.deficit(2) <= 0, bench.cycle(), "flushed queue kept its credit after its last decode",
                     bench.deficit(2));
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

void finish(Bench& bench, VerilatedContext* context, Stats& total, const char* name) {
  std::printf(
      "  %s: %llu rounds, %llu changes of Df, %llu dispatches without credit (%llu into an engine with work), %llu orders "
      "checked\n",
      name, (unsigned long long)bench.model_rounds, (unsigned long long)bench.model_fe_changes,
      (unsigned long long)bench.model_rule3, (unsigned long long)bench.model_rule3_sparse,
      (unsigned long long)bench.model_orders);
  bench.stats.expect(bench.model_rounds > 0, bench.cycle(), "rounds seen on the deficits");
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// backlogged queues of equal weight get equal engine cycles; a share below 95% of the
// weighted one fails
void check_equal_shares(Bench& bench, uint64_t first, uint64_t last, int a, int b) {
  double used[kQueues];
  double busy[kEngines];
  bench.window_cycles(first, last, used, busy);
  double sum = used[a] + used[b];
  for (int q : {a, b}) {
    double share = sum > 0 ? used[q] / sum : 0;
    std::printf("  queue %d: %.0f engine cycles, share %.3f\n", q, used[q], share);
    bench.stats.expect(share >= 0.95 * 0.5, bench.cycle(), "share of a backlogged weight-1 queue", q, long(share * 1000));
  }
}

JobSpec sized(std::mt19937& rng, int queue, int estimate, int actual, int fe) {
  JobSpec spec = plain(rng, queue);
  spec.estimate = estimate;
  spec.actual = actual;
  spec.fe_estimate = fe;
  spec.llr_delay = 0;
  return spec;
}

Bench& backlog_bench(Bench& bench) {
  bench.ready_percent = 100;
  bench.model_checks = true;
  bench.decode_divisor = 1;
  bench.parser_fill = true;
  for (int q = 0; q < kQueues; ++q) {
    bench.enable[q] = q < 2;
    bench.slot_limit[q] = 16;
  }
  return bench;
}

// short decodes against long decodes, both weight 1 and backlogged
void test_short_long(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  backlog_bench(bench);
  std::uniform_int_distribution<int> jitter(0, 80);
  for (int i = 0; i < 2400; ++i) {
    int estimate = 400 + jitter(bench.rng());
    bench.add_job(sized(bench.rng(), 0, estimate, estimate * 9 / 10, 40 + jitter(bench.rng())));
  }
  for (int i = 0; i < 120; ++i) bench.add_job(sized(bench.rng(), 1, 11346, 10000 + 10 * jitter(bench.rng()), 600));
  bench.reset();
  const uint64_t first = 40000;
  const uint64_t last = 840000;
  while (bench.cycle() < last) bench.step();
  check_equal_shares(bench, first, last, 0, 1);
  finish(bench, context.get(), total, "short against long");
}

// longest stretch an engine had no decode inside a window
uint64_t longest_gap(const Bench& bench, int engine, uint64_t first, uint64_t last) {
  std::vector<std::pair<uint64_t, uint64_t>> spans;
  for (const Bench::Decode& decode : bench.decodes)
    if (decode.engine == engine) spans.push_back({decode.start, decode.done});
  std::sort(spans.begin(), spans.end());
  uint64_t worst = 0;
  for (size_t i = 1; i < spans.size(); ++i)
    if (spans[i - 1].second >= first && spans[i].first <= last && spans[i].first > spans[i - 1].second)
      worst = std::max(worst, spans[i].first - spans[i - 1].second);
  return worst;
}

// queue 0 alternates early termination and the iteration cap, queue 1 is steady
void test_scale_swing(uint32_t seed, Stats& total, int slots) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  backlog_bench(bench);
  for (int q = 0; q < 2; ++q) bench.slot_limit[q] = slots;
  for (int i = 0; i < 300; ++i) bench.add_job(sized(bench.rng(), 0, 11346, i % 2 ? 11346 : 567, 600));
  for (int i = 0; i < 600; ++i) bench.add_job(sized(bench.rng(), 1, 2928, 2928, 300));
  bench.reset();
  const uint64_t first = 40000;
  const uint64_t last = 840000;
  while (bench.cycle() < last) bench.step();
  check_equal_shares(bench, first, last, 0, 1);
  for (int e = 0; e < kEngines; ++e)
    std::printf("  engine %d: longest gap between decodes %llu cycles\n", e,
                (unsigned long long)longest_gap(bench, e, first, last));
  finish(bench, context.get(), total, "scale swing");
}

// Queue 0 may hold one output slot, so while its decode runs to the cap on one engine its
// next job has credit and is not ready. It holds rounds back, and queue 1, in debt, keeps
// the other engine busy by dispatching into it when it is short of work.
void test_capped_engine(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  backlog_bench(bench);
  bench.slot_limit[0] = 1;
  std::uniform_int_distribution<int> jitter(0, 400);
  for (int i = 0; i < 40; ++i) bench.add_job(sized(bench.rng(), 0, 11346, 11346, 600));
  for (int i = 0; i < 1200; ++i) {
    int estimate = 1000 + jitter(bench.rng());
    bench.add_job(sized(bench.rng(), 1, estimate, estimate * 3 / 4, 100));
  }
  bench.reset();
  const uint64_t first = 20000;
  const uint64_t last = 320000;
  while (bench.cycle() < last) bench.step();
  double used[kQueues];
  double busy[kEngines];
  bench.window_cycles(first, last, used, busy);
  for (int e = 0; e < kEngines; ++e) {
    double fraction = busy[e] / double(last - first);
    std::printf("  engine %d busy %.3f\n", e, fraction);
    bench.stats.expect(fraction >= 0.9, bench.cycle(), "engine idle while rounds were held back", e, long(fraction * 1000));
  }
  bench.stats.expect(bench.model_rule3 > 0, bench.cycle(), "no dispatch without credit in the capped-decode run");
  finish(bench, context.get(), total, "capped decode on one engine");
}

// a queue that goes idle with credit loses it, and one that goes idle in debt repays it
void test_idle_credit(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  backlog_bench(bench);
  for (int q : {2, 3}) bench.enable[q] = true;
  bench.weight[2] = 8;
  for (int i = 0; i < 60; ++i) bench.add_job(sized(bench.rng(), 0, 6000, 5000, 300));
  for (int i = 0; i < 5; ++i) {
    JobSpec spec = sized(bench.rng(), 2, 400, 100, 50);
    spec.not_before = 5000;
    bench.add_job(spec);
  }
  for (int i = 0; i < 2; ++i) {
    // decodes that outlast their estimates leave a debt behind
    JobSpec spec = sized(bench.rng(), 3, 100, 60000, 50);
    spec.not_before = 12000;
    bench.add_job(spec);
  }
  bench.reset();
  long credit_peak = 0;
  long debt_low = 0;
  auto all_done = [&] {
    for (int q : {2, 3})
      for (const JobSpec& spec : bench.jobs[q])
        if (!bench.done_at.count(spec.jid())) return false;
    return true;
  };
  uint64_t limit = 400000;
  while (bench.cycle() < limit && !all_done()) {
    bench.step();
    credit_peak = std::max(credit_peak, bench.deficit(2));
    debt_low = std::min(debt_low, bench.deficit(3));
  }
  uint64_t idle_from = bench.cycle() + 12;
  while (bench.cycle() < idle_from) bench.step();
  long debt_end = bench.deficit(3);
  for (int i = 0; i < 20000; ++i) {
    bench.step();
    bench.stats.expect(bench.deficit(2) <= 0, bench.cycle(), "idle queue kept its credit", bench.deficit(2));
    bench.stats.expect(bench.deficit(3) >= debt_end, bench.cycle(), "idle queue's debt grew", bench.deficit(3), debt_end);
    debt_end = bench.deficit(3);
  }
  std::printf("  idle queues: credit peak %ld, debt %ld repaid to %ld\n", credit_peak, debt_low, debt_end);
  bench.stats.expect(credit_peak > 0, bench.cycle(), "queue 2 never held credit");
  bench.stats.expect(debt_low < 0, bench.cycle(), "queue 3 went idle without a debt", debt_low);
  bench.stats.expect(debt_end > debt_low, bench.cycle(), "rounds did not repay the debt of an idle queue", debt_end);
  finish(bench, context.get(), total, "idle with credit");
}

// A cut of both quanta lands in the cycle before a charge of queue 0 reaches De, with De above
// the new upper limit by more than the charge. Both deficits must lie within the new limits
// from the fifth cycle after the new quanta are driven, and no assertion may fire.
void test_limit_change(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  bench.ready_percent = 100;
  bench.decode_divisor = 1;
  bench.parser_fill = true;
  bench.deficit_rules = false;
  for (int q = 0; q < kQueues; ++q) {
    bench.enable[q] = q < 4;
    bench.slot_limit[q] = 8;
  }
  bench.quantum = 1016809;
  bench.fe_quantum = 1016809;
  std::uniform_int_distribution<int> jitter(0, 40);
  for (int q = 0; q < 4; ++q)
    for (int i = 0; i < 300; ++i) bench.add_job(sized(bench.rng(), q, 80 + jitter(bench.rng()), 60, 20));
  bench.reset();

  const long cuts[2] = {963638, 316068};
  int done = 0;
  while (done < 2 && bench.cycle() < 200000) {
    bench.step();
    if (!bench.harq_waiting(0)) continue;
    const JobSpec& head = bench.jobs[0][bench.completed(0)];
    long new_cap = cuts[done] + kBalanceMargin;
    if (bench.deficit(0) <= new_cap + head.estimate || bench.fe_deficit(0) <= new_cap + head.fe_estimate) continue;
    std::printf("  quantum %ld to %ld with De %ld and Df %ld, charge of job %d in the third cycle after\n",
                bench.quantum, cuts[done], bench.deficit(0), bench.fe_deficit(0), bench.harq_job());
    bench.change_quanta(cuts[done], cuts[done]);
    bench.harq_after(3);
    ++done;
    for (int i = 0; i < 200; ++i) bench.step();
  }
  bench.stats.expect(done == 2, bench.cycle(), "both cuts met a charge of queue 0", done);
  for (int i = 0; i < 2000; ++i) bench.step();
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the limit-change run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// Jobs whose charges exceed a round keep four queues in debt, so a round follows soon after
// every queue has been charged. While every queue is in debt and one lies more than one new
// credit below the new floor, the quantum is cut to 1,024 for twelve cycles, zero to three
// cycles later, so that cuts meet rounds in every cycle of the settling limits. Both deficits
// are checked against their limits in every cycle.
void test_floor_change(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  bench.ready_percent = 100;
  bench.decode_divisor = 20000;
  bench.parser_fill = true;
  bench.deficit_rules = false;
  for (int q = 0; q < kQueues; ++q) {
    bench.enable[q] = q < 4;
    bench.slot_limit[q] = 8;
  }
  const long high = 200000;
  const long low = 1024;
  bench.quantum = high;
  bench.fe_quantum = high;
  std::uniform_int_distribution<int> jitter(0, 20000);
  for (int q = 0; q < 4; ++q) {
    for (int i = 0; i < 600; ++i) {
      int estimate = 230000 + jitter(bench.rng());
      bench.add_job(sized(bench.rng(), q, estimate, estimate - 1000, 60));
    }
  }
  bench.reset();

  std::uniform_int_distribution<int> delay(0, 3);
  const long deep = -(2 * low + kBalanceMargin);
  int cuts = 0;
  uint64_t next = 0;
  while (cuts < 200 && bench.cycle() < 400000) {
    bench.step();
    bool debt = true;
    bool below = false;
    for (int q = 0; q < 4; ++q) {
      debt &= bench.deficit(q) < 0;
      below |= bench.deficit(q) < deep;
    }
    if (bench.cycle() < next || !debt || !below) continue;
    for (int i = delay(bench.rng()); i > 0; --i) bench.step();
    bench.change_quanta(low, high);
    for (int i = 0; i < 12; ++i) bench.step();
    bench.change_quanta(high, high);
    next = bench.cycle() + 8;
    ++cuts;
  }
  std::printf("  %d cuts to %ld with every queue in debt and one below %ld, %zu dispatches\n", cuts, low, deep,
              bench.dispatch_order.size());
  bench.stats.expect(cuts == 200, bench.cycle(), "cuts with a queue deep in debt", cuts);
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the floor-change run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

// The slot limits of queues 0 to 3 are cut, to zero or to the slots held, and raised, and the
// enables of queues 4 to 15 are toggled, at random times and often in consecutive cycles. The
// packer keeps slots for up to 3,000 cycles more, so the limits and the reserve bind. Every
// reservation is checked against the slot limits and enables of its decision cycle.
void test_slot_limit_change(uint32_t seed, Stats& total) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->randReset(2);
  Bench bench(seed, context.get());
  bench.parser_fill = true;
  bench.slot_hold = 3000;
  const int weights[6] = {1, 2, 1, 3, 1, 1};
  for (int q = 0; q < kQueues; ++q) {
    bench.weight[q] = q < 6 ? weights[q] : 1;
    bench.slot_limit[q] = q < 4 ? 4 : 12;
    bench.enable[q] = q < 6 || bench.percent() < 50;
  }
  for (int q = 0; q < 6; ++q)
    for (int i = 0; i < 500; ++i) bench.add_job(plain(bench.rng(), q));
  bench.reset();

  long limit_writes = 0;
  long zero_cuts = 0;
  long wide_cuts = 0;
  long held_cuts = 0;
  long raises = 0;
  long enable_writes = 0;
  long consecutive = 0;
  bool changed_before = false;
  std::uniform_int_distribution<int> limited(0, 3);
  std::uniform_int_distribution<int> toggled(4, kQueues - 1);
  std::uniform_int_distribution<int> value(1, 8);
  const uint64_t stop = bench.cycle() + 150000;
  while (bench.cycle() < stop && !bench.all_registered()) {
    // a write in about one cycle of eight, and then in the next cycle with even odds
    bool change = bench.percent() < (changed_before ? 50 : 12);
    if (change) {
      consecutive += changed_before;
      int kind = bench.percent();
      if (kind < 60) {
        int q = limited(bench.rng());
        int old = bench.slot_limit[q];
        // limits of 32 and above make the next cut change the top bit of the field
        int want = kind < 15   ? 0
                   : kind < 35 ? bench.held(q)
                   : kind < 45 ? bench.held(q) + 1
                   : kind < 52 ? bench.held(q) + 32
                               : value(bench.rng());
        bench.slot_limit[q] = want;
        ++limit_writes;
        wide_cuts += old >= 32 && want < 32;
        zero_cuts += want == 0 && old > 0;
        held_cuts += want > 0 && want == bench.held(q) && old > want;
        raises += want > old;
      } else {
        int q = toggled(bench.rng());
        bench.enable[q] = !bench.enable[q];
        ++enable_writes;
      }
    }
    changed_before = change;
    bench.step();
  }
  for (int q = 0; q < 4; ++q) bench.slot_limit[q] = 4;
  bench.run_until_done(400000);

  std::printf("  %ld slot-limit writes (%ld cuts to zero, %ld to the slots held, %ld from 32 or more, %ld raises), %ld "
              "enable writes, %ld in the cycle after another\n",
              limit_writes, zero_cuts, held_cuts, wide_cuts, raises, enable_writes, consecutive);
  std::printf("  %llu reservations checked, %llu with one slot above the reserve, %llu taking the last slot below the "
              "limit, %llu rounds\n",
              (unsigned long long)bench.model_reservations, (unsigned long long)bench.model_tight_reserve,
              (unsigned long long)bench.model_last_slot, (unsigned long long)bench.model_rounds);
  bench.stats.expect(zero_cuts > 0 && held_cuts > 0 && wide_cuts > 0 && raises > 0 && enable_writes > 0 && consecutive > 0,
                     bench.cycle(),
                     "every kind of write made");
  bench.stats.expect(bench.model_rounds > 0, bench.cycle(), "rounds seen on the deficits");
  bench.stats.expect(bench.model_tight_reserve > 0 && bench.model_last_slot > 0, bench.cycle(),
                     "reservations against a binding reserve and limit", long(bench.model_tight_reserve),
                     long(bench.model_last_slot));
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed in the slot-limit run");
  total.checks += bench.stats.checks;
  total.mismatches += bench.stats.mismatches;
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IONBF, 0);
  uint32_t seed = 1;
  bool early_stop_shares = false;
  bool front_end_shares = false;
  bool limit_change = false;
  bool slot_limit_change = false;
  for (int i = 1; i < argc; ++i) {
    std::sscanf(argv[i], "+seed=%u", &seed);
    if (std::string(argv[i]) == "+early_stop_shares") early_stop_shares = true;
    if (std::string(argv[i]) == "+front_end_shares") front_end_shares = true;
    if (std::string(argv[i]) == "+limit_change") limit_change = true;
    if (std::string(argv[i]) == "+slot_limit_change") slot_limit_change = true;
  }
  Stats total;
  if (limit_change) {
    test_limit_change(seed + 18, total);
    test_floor_change(seed + 19, total);
    std::printf("unit-sched limit change%s: %llu checks, %llu mismatches\n", TB_INLINE ? "" : " (look-aside)",
                (unsigned long long)total.checks, (unsigned long long)total.mismatches);
    return (total.mismatches == 0 && total.checks > 0) ? 0 : 1;
  }
  if (slot_limit_change) {
    test_slot_limit_change(seed + 20, total);
    std::printf("unit-sched slot-limit change%s: %llu checks, %llu mismatches\n", TB_INLINE ? "" : " (look-aside)",
                (unsigned long long)total.checks, (unsigned long long)total.mismatches);
    return (total.mismatches == 0 && total.checks > 0) ? 0 : 1;
  }
  if (front_end_shares) {
    // every queue bound by the front end, run by its own target
    test_weights(seed + 1, total, Mix::kFrontEnd);
    std::printf("unit-sched front-end shares%s: %llu checks, %llu mismatches\n", TB_INLINE ? "" : " (look-aside)",
                (unsigned long long)total.checks, (unsigned long long)total.mismatches);
    return (total.mismatches == 0 && total.checks > 0) ? 0 : 1;
  }
  if (early_stop_shares) {
    // shares with decodes far below their estimates
    test_weights(seed + 6, total, Mix::kEarlyStop);
    std::printf("unit-sched early-stop shares%s: %llu checks, %llu mismatches\n", TB_INLINE ? "" : " (look-aside)",
                (unsigned long long)total.checks, (unsigned long long)total.mismatches);
    return (total.mismatches == 0 && total.checks > 0) ? 0 : 1;
  }
  test_weights(seed, total, Mix::kEngine);
  test_weights(seed + 5, total, Mix::kPairedDone);
  // the rules with decodes far below their estimates; the shares are checked by the next target
  test_weights(seed + 6, total, Mix::kEarlyStop, false);
  test_weights(seed + 7, total, Mix::kWide);
  test_flood(seed + 8, total);
  test_head_cap(seed + 9, total);
  test_flush_loaded(seed + 10, total);
  test_short_long(seed + 13, total);
  test_scale_swing(seed + 14, total, 16);
  test_scale_swing(seed + 17, total, 4);
  test_capped_engine(seed + 15, total);
  test_idle_credit(seed + 16, total);
  test_mixed(seed + 2, total);
  test_flush(seed + 3, total);
  test_flush_gap(seed + 12, total);
  test_start_choice(seed + 4, total);
  test_tb_pair(seed + 11, total);
  std::printf("unit-sched%s: %llu checks, %llu mismatches\n", TB_INLINE ? "" : " (look-aside)",
              (unsigned long long)total.checks, (unsigned long long)total.mismatches);
  return (total.mismatches == 0 && total.checks > 0) ? 0 : 1;
}
