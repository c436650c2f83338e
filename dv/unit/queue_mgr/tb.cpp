#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vgdr_queue_mgr.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

#if !defined(TB_INLINE)
#error "TB_INLINE must match the verilated parameter"
#endif

namespace {

constexpr bool kInline = TB_INLINE != 0;
constexpr int kQueues = 16;

struct Layout {
  std::vector<std::pair<std::string, int>> fields;
  int total() const {
    int bits = 0;
    for (const auto& f : fields) bits += f.second;
    return bits;
  }
  int lsb(const std::string& name) const {
    int pos = total();
    for (const auto& f : fields) {
      pos -= f.second;
      if (f.first == name) return pos;
    }
    std::fprintf(stderr, "no field %s\n", name.c_str());
    std::exit(2);
  }
  int width(const std::string& name) const {
    for (const auto& f : fields)
      if (f.first == name) return f.second;
    std::exit(2);
  }
};

const Layout kDesc{{{"tag", 32}, {"bg", 1}, {"zc", 9}, {"rv", 2}, {"qm", 4}, {"e", 17},
                    {"ncb", 15}, {"filler", 14}, {"tbs", 21}, {"cb_count", 8}, {"cb_index", 8},
                    {"harq_proc", 4}, {"ndi", 1}, {"harq_en", 1}, {"et_en", 1},
                    {"iter_limit", 5}, {"generation", 8}, {"llr_addr", 64}, {"out_addr", 64}}};
const Layout kCfg{{{"enable", 1}, {"weight", 8}, {"harq_quota", 14}, {"pool_share", 10},
                   {"slot_limit", 6}, {"iter_cap", 5}, {"desc_ring_log2", 5},
                   {"cpl_ring_log2", 5}, {"desc_base", 64}, {"cpl_base", 64}, {"irq_count", 8},
                   {"irq_timer", 16}}};
const Layout kCpl{{{"tag", 32}, {"status", 5}, {"cb_crc_ok", 1}, {"tb_crc_ok", 1},
                   {"tb_last", 1}, {"harq_stored", 1}, {"converged", 1}, {"iterations", 5},
                   {"queue", 4}, {"ring_index", 16}, {"cycles", 20}}};
const Layout kStatus{{{"desc_pi", 16}, {"desc_ci", 16}, {"cpl_pi", 16}, {"cpl_ci", 16},
                      {"flushing", 1}, {"flush_done", 1}, {"completed", 32}, {"errors", 32},
                      {"harq_not_stored", 32}, {"cycles", 32}}};
const Layout kBusReq{{{"addr", 64}, {"beats", 13}, {"llrs", 17}, {"tag", 9}}};
const Layout kRdData{{{"data", 256}, {"last", 1}, {"error", 1}, {"tag", 9}}};
const Layout kWrData{{{"data", 256}, {"strb", 32}, {"last", 1}}};

template <typename W>
void put_bits(W& words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int pos = lsb + i;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> i) & 1u)
      words[pos / 32] |= mask;
    else
      words[pos / 32] &= ~mask;
  }
}

template <typename W>
uint64_t get_bits(const W& words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int pos = lsb + i;
    value |= static_cast<uint64_t>((words[pos / 32] >> (pos % 32)) & 1u) << i;
  }
  return value;
}

using Raw = std::array<uint32_t, 16>;

// fields of a raw descriptor, per the word layout of the descriptor table
std::map<std::string, uint64_t> unpack_desc(const Raw& w) {
  return {{"tag", w[0]},
          {"zc", w[1] & 0x1ff},
          {"bg", (w[1] >> 12) & 1},
          {"rv", (w[1] >> 16) & 3},
          {"qm", (w[1] >> 24) & 15},
          {"e", w[2] & 0x1ffff},
          {"ncb", w[3] & 0x7fff},
          {"filler", w[4] & 0x3fff},
          {"tbs", w[5] & 0x1fffff},
          {"cb_count", w[6] & 0xff},
          {"cb_index", (w[6] >> 8) & 0xff},
          {"harq_proc", (w[6] >> 16) & 15},
          {"ndi", (w[6] >> 20) & 1},
          {"harq_en", (w[6] >> 21) & 1},
          {"et_en", (w[6] >> 22) & 1},
          {"iter_limit", (w[6] >> 24) & 31},
          {"generation", w[7] & 0xff},
          {"llr_addr", w[8] | (static_cast<uint64_t>(w[9]) << 32)},
          {"out_addr", w[10] | (static_cast<uint64_t>(w[11]) << 32)}};
}

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;
  void expect(bool ok, const std::string& what) {
    ++checks;
    if (ok) return;
    if (mismatches < 25) std::printf("mismatch: %s\n", what.c_str());
    ++mismatches;
  }
};

struct Posted {
  uint16_t index;
  Raw raw;
  bool bus_error = false;
};

struct Delivered {
  uint16_t index;
  uint32_t tag;
};

struct CplSent {
  uint16_t index;
  uint32_t tag;
  int status;
  int stored;
  int cycles;
  int iterations;
};

struct ReadBurst {
  int queue;
  uint64_t addr;
  int beats;
  int tag;
  uint64_t due;
};

struct WriteReq {
  uint64_t addr;
  int tag;
};

enum StatField { kStatCompleted, kStatErrors, kStatNotStored, kStatCycles, kStatFields };
const char* const kStatNames[kStatFields] = {"completed", "errors", "harq_not_stored", "cycles"};
const char* const kStatRegisters[kStatFields] = {"S_COMPLETED", "S_ERRORS", "S_HARQ_NOT_STORED",
                                                 "S_CYCLES"};

// an accepted completion on its way through the completion stages
struct StatEntry {
  int queue;
  uint64_t accepted;
  uint64_t entered = 0;  // cycle it entered its present stage
  int64_t req_at = -1;
  int64_t data_at = -1;
  bool late_entry = false;
  uint64_t delta[kStatFields] = {};
};

struct Queue {
  bool enabled = true;
  int desc_log2 = 5;
  int cpl_log2 = 5;
  uint64_t desc_base = 0;
  uint64_t cpl_base = 0;
  int irq_count = 1;
  int irq_timer = 0;

  uint16_t desc_pi = 0;
  uint16_t cpl_ci = 0;
  std::map<uint16_t, Posted> ring;      // posted descriptors by index
  std::deque<uint16_t> expect_order;    // indices that must be delivered, in order
  std::deque<Delivered> to_complete;    // delivered and not yet completed
  std::deque<CplSent> expect_cpl;       // completions sent, waiting to appear in the ring
  uint16_t cpl_written = 0;             // completions seen written
  uint64_t completed = 0, errors = 0, not_stored = 0, cycles = 0;
  bool flushing = false;
  bool flush_done = false;
  int flush_free_seen = 0;
  uint64_t flush_clear_at = 0;
  uint64_t flush_set_at = 0;
  uint64_t shown[kStatFields] = {};  // statistics the rule allows to be read now
  uint64_t last_accepted = 0, last_left = 0;
  // irq reference
  uint32_t age = 0;
  uint16_t last_ci = 0;
  bool irq = false;
  bool err_irq = false;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, uint64_t seed)
      : top_(new Vgdr_queue_mgr(ctx)), rng_(seed), seed_(seed) {}
  int run();

 private:
  std::unique_ptr<Vgdr_queue_mgr> top_;
  std::mt19937_64 rng_;
  uint64_t seed_;
  Stats stats_;
  Queue q_[kQueues];
  uint64_t cycle_ = 0;
  int ready_pct_ = 80;
  int cpl_pct_ = 50;
  int err_pct_ = 0;
  int harq_idle_pct_ = 100;
  bool auto_consume_ = true;
  uint32_t hold_mask_ = 0;
  bool check_stats_ = false;
  uint32_t err_irq_ = 0;
  uint64_t timer_restarts_ = 0;
  uint64_t desc_errors_seen_ = 0;
  uint64_t cpl_errors_seen_ = 0;

  // completion write stalls
  bool hold_writes_ = false;
  int req_stall_ = 0;
  int data_stall_ = 0;

  // statistics timing reference: first, address and write stage
  std::deque<StatEntry> stat_accepted_;  // first stage from the next cycle
  std::optional<StatEntry> stat_first_;
  std::optional<StatEntry> stat_address_;
  std::optional<StatEntry> stat_write_;
  uint64_t held_ = 0;
  uint64_t held_longest_ = 0;
  uint64_t held_by_data_ = 0;
  uint64_t address_held_ = 0;
  uint64_t split_writes_ = 0;
  uint64_t stat_early_ = 0;
  uint64_t stat_late_ = 0;

  // event inputs for the next edge
  struct Doorbell {
    int queue;
    uint16_t index;
    std::vector<uint16_t> posted;
  };
  std::deque<Doorbell> doorbells_;
  int db_pending_[kQueues] = {};
  int win_writes_[kQueues] = {};
  uint64_t stable_until_[kQueues] = {};
  uint32_t flush_ending_ = 0;
  std::deque<std::pair<int, uint16_t>> cpl_cis_;
  uint32_t flush_pulse_ = 0;

  // LA bus models
  std::deque<ReadBurst> reads_;
  int read_beat_ = 0;
  std::deque<WriteReq> write_reqs_;
  std::deque<std::pair<std::array<uint32_t, 8>, uint32_t>> write_data_;  // data, strobes
  std::deque<std::pair<uint64_t, std::pair<int, bool>>> write_rsps_;      // due, tag, error
  std::map<uint64_t, std::array<uint8_t, 16>> host_cpl_;                  // completion memory

  // IN window traffic
  struct WinOp {
    bool write;
    uint32_t addr;
    uint32_t data;
    int kind;  // 0 plain, 1 completion read check, 2 descriptor read check
    int queue;
    uint32_t expect;
  };
  std::deque<WinOp> win_ops_;
  bool win_waiting_ = false;
  WinOp win_cur_{};

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(int pct) { return rand_int(0, 99) < pct; }

  void drive_cfg();
  void post(int queue, int count);
  void tick();
  void sample_outputs(bool& cpl_taken);
  void check_status();
  void check_irq();
  void check_offers();
  void take_write(bool request);
  void advance_stats();
  void settle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }
  bool idle();
  uint16_t oldest_open(int q);
  void run_until_idle(uint64_t limit, const std::string& what);
};

void Bench::drive_cfg() {
  for (int q = 0; q < kQueues; q++) {
    auto& w = top_->queue_cfg_i[q];
    for (int i = 0; i < 7; i++) w[i] = 0;
    put_bits(w, kCfg.lsb("enable"), 1, q_[q].enabled);
    put_bits(w, kCfg.lsb("desc_ring_log2"), 5, q_[q].desc_log2);
    put_bits(w, kCfg.lsb("cpl_ring_log2"), 5, q_[q].cpl_log2);
    put_bits(w, kCfg.lsb("desc_base"), 64, q_[q].desc_base);
    put_bits(w, kCfg.lsb("cpl_base"), 64, q_[q].cpl_base);
    put_bits(w, kCfg.lsb("irq_count"), 8, q_[q].irq_count);
    put_bits(w, kCfg.lsb("irq_timer"), 16, q_[q].irq_timer);
  }
}

// writes count descriptors behind the producer index and rings the doorbell
void Bench::post(int queue, int count) {
  Queue& s = q_[queue];
  uint16_t index = s.desc_pi;
  for (int i = 0; i < count; i++, index++) {
    Posted p;
    p.index = index;
    for (auto& w : p.raw) w = static_cast<uint32_t>(rng_());
    p.bus_error = !kInline && chance(err_pct_);
    s.ring[index] = p;
    if (kInline) {
      uint32_t slot = index & 31;
      for (int word = 0; word < 16; word++) {
        win_ops_.push_back({true, 0x10000u + 0x800u * queue + 0x40u * slot + 4u * word,
                            p.raw[word], 0, queue, 0});
        win_writes_[queue]++;
      }
      // read two words back, one stored and one reserved
      win_ops_.push_back({false, 0x10000u + 0x800u * queue + 0x40u * slot + 4u * 5, 0, 2, queue,
                          p.raw[5]});
      win_ops_.push_back({false, 0x10000u + 0x800u * queue + 0x40u * slot + 4u * 13, 0, 2, queue,
                          0});
    }
  }
  Doorbell db;
  db.queue = queue;
  db.index = index;
  for (uint16_t i = s.desc_pi; i != index; i++) db.posted.push_back(i);
  s.desc_pi = index;
  db_pending_[queue]++;
  doorbells_.push_back(db);
}

bool Bench::idle() {
  for (auto& s : q_) {
    if (!s.expect_order.empty() || !s.to_complete.empty() || !s.expect_cpl.empty()) return false;
  }
  return doorbells_.empty() && win_ops_.empty() && !win_waiting_ && reads_.empty() &&
         write_reqs_.empty() && write_rsps_.empty();
}

void Bench::run_until_idle(uint64_t limit, const std::string& what) {
  uint64_t start = cycle_;
  while (!idle() && cycle_ - start < limit) tick();
  stats_.expect(idle(), what + " drained");
  // statistics are compared once the completion pipeline is empty
  settle(8);
  check_stats_ = true;
  tick();
  check_stats_ = false;
  if (!idle()) {
    for (int q = 0; q < kQueues; q++) {
      const Queue& s = q_[q];
      if (!s.expect_order.empty() || !s.to_complete.empty() || !s.expect_cpl.empty())
        std::printf("  queue %d: %zu to deliver, %zu to complete, %zu to write\n", q,
                    s.expect_order.size(), s.to_complete.size(), s.expect_cpl.size());
    }
  }
}

void Bench::check_status() {
  for (int q = 0; q < kQueues; q++) {
    const auto& w = top_->queue_status_o[q];
    Queue& s = q_[q];
    auto field = [&](const char* name) {
      return get_bits(w, kStatus.lsb(name), kStatus.width(name));
    };
    if (check_stats_) {
      char text[200];
      std::snprintf(text, sizeof text, "queue %d statistics (completed %llu/%llu)", q,
                    (unsigned long long)field("completed"), (unsigned long long)s.completed);
      stats_.expect(field("completed") == (s.completed & 0xffffffffu) &&
                        field("errors") == (s.errors & 0xffffffffu) &&
                        field("harq_not_stored") == (s.not_stored & 0xffffffffu) &&
                        field("cycles") == (s.cycles & 0xffffffffu),
                    text);
    }
    for (int f = 0; f < kStatFields; f++) {
      uint64_t seen = field(kStatNames[f]);
      uint64_t want = s.shown[f] & 0xffffffffu;
      ++stats_.checks;
      if (seen == want) continue;
      if (f == kStatCompleted) (seen > want ? stat_early_ : stat_late_)++;
      if (stats_.mismatches < 25) {
        long long waiting = -1;
        if (stat_first_ && stat_first_->queue == q) {
          waiting = static_cast<long long>(stat_first_->accepted);
        } else {
          for (const auto& e : stat_accepted_) {
            if (e.queue == q) {
              waiting = static_cast<long long>(e.accepted);
              break;
            }
          }
        }
        std::printf("mismatch: cycle %llu queue %d %s read %llu, the rule gives %llu (last "
                    "counted completion accepted in cycle %llu and left the first stage in "
                    "cycle %llu, oldest not counted accepted in cycle %lld)\n",
                    (unsigned long long)cycle_, q, kStatRegisters[f], (unsigned long long)seen,
                    (unsigned long long)want, (unsigned long long)s.last_accepted,
                    (unsigned long long)s.last_left, waiting);
      }
      ++stats_.mismatches;
    }
    if (db_pending_[q] == 0 && cycle_ > stable_until_[q]) {
      stats_.expect(field("desc_pi") == s.desc_pi, "queue " + std::to_string(q) + " desc_pi");
    }
    if (cycle_ > s.flush_clear_at + 1 && cycle_ > s.flush_set_at + 1) {
      stats_.expect(field("flushing") == (s.flushing ? 1u : 0u), "flushing status");
      stats_.expect(field("flush_done") == (s.flush_done ? 1u : 0u), "flush-done status");
    }
    if (s.flushing && cycle_ > stable_until_[q] && cycle_ > s.flush_set_at + 1) {
      stats_.expect(field("desc_ci") == field("desc_pi"), "consumer follows producer in a flush");
    }
    if (!kInline) {
      stats_.expect(field("cpl_pi") == s.cpl_written, "queue " + std::to_string(q) + " cpl_pi");
    }
  }
}

// interrupt rule: level set by count or by age, cleared when the ring is consumed
void Bench::check_irq() {
  for (int q = 0; q < kQueues; q++) {
    Queue& s = q_[q];
    const auto& w = top_->queue_status_o[q];
    uint16_t pi = get_bits(w, kStatus.lsb("cpl_pi"), 16);
    uint16_t ci = get_bits(w, kStatus.lsb("cpl_ci"), 16);
    bool got = (top_->irq_o >> q) & 1u;
    bool err_irq = (top_->err_irq_i >> q) & 1u;
    stats_.expect(got == (s.irq || err_irq), "queue " + std::to_string(q) +
                                                 " irq level at cycle " + std::to_string(cycle_));
    stats_.expect(((top_->irq_status_o >> q) & 1u) == got, "irq status mirrors irq");
    uint16_t pending = pi - ci;
    bool empty = pending == 0;
    // a consumer update restarts the age, so the timer never fires before the oldest
    // unconsumed entry has waited irq_timer cycles
    bool consumed = ci != s.last_ci;
    s.last_ci = ci;
    bool count_hit = s.irq_count != 0 && pending >= s.irq_count;
    bool timer_hit = s.irq_timer != 0 && !consumed && s.age >= static_cast<uint32_t>(s.irq_timer);
    if (consumed && !empty && s.age != 0) timer_restarts_++;
    if (empty)
      s.irq = false;
    else if (count_hit || timer_hit)
      s.irq = true;
    if (empty || consumed)
      s.age = 0;
    else if (s.age != 0xffff)
      s.age++;
  }
}

void Bench::sample_outputs(bool& cpl_taken) {
  // descriptors to the parser
  uint32_t want_desc_err = 0;
  if (top_->desc_valid_o && top_->desc_ready_i) {
    int jid = top_->desc_jid_o;
    int queue = jid >> 5;
    Queue& s = q_[queue];
    if (s.expect_order.empty()) {
      stats_.expect(false, "descriptor delivered on queue " + std::to_string(queue) +
                               " with nothing expected");
    } else {
      uint16_t index = s.expect_order.front();
      s.expect_order.pop_front();
      const Posted& p = s.ring[index];
      stats_.expect((jid & 31) == (index & 31), "descriptor slot");
      stats_.expect(top_->desc_error_o == p.bus_error, "descriptor error flag");
      if (p.bus_error) want_desc_err |= 1u << queue;
      if (!p.bus_error) {
        auto want = unpack_desc(p.raw);
        for (const auto& kv : want) {
          uint64_t got = get_bits(top_->desc_o, kDesc.lsb(kv.first), kDesc.width(kv.first));
          stats_.expect(got == kv.second, "descriptor field " + kv.first);
        }
      }
      // the fetch rule: at most 32 jobs in flight and a reserved completion entry
      int in_flight = static_cast<int>(s.to_complete.size() + s.expect_cpl.size()) + 1;
      int unconsumed = static_cast<uint16_t>(s.cpl_written - s.cpl_ci);
      int cpl_size = kInline ? 32 : (1 << s.cpl_log2);
      stats_.expect(in_flight <= 32, "at most 32 jobs in flight");
      stats_.expect(in_flight + unconsumed <= cpl_size, "completion entry reserved");
      s.to_complete.push_back({index, p.raw[0]});
    }
  }

  stats_.expect(top_->err_desc_rd_o == want_desc_err, "descriptor error event");
  desc_errors_seen_ += want_desc_err != 0;

  // completions accepted from the packer
  if (cpl_taken) {
    const auto& w = top_->cpl_i;
    int queue = get_bits(w, kCpl.lsb("queue"), 4);
    Queue& s = q_[queue];
    CplSent c;
    c.index = s.to_complete.front().index;
    c.tag = s.to_complete.front().tag;
    c.status = get_bits(w, kCpl.lsb("status"), 5);
    c.stored = get_bits(w, kCpl.lsb("harq_stored"), 1);
    c.cycles = get_bits(w, kCpl.lsb("cycles"), 20);
    c.iterations = get_bits(w, kCpl.lsb("iterations"), 5);
    s.to_complete.pop_front();
    s.expect_cpl.push_back(c);
    s.completed++;
    if (c.status != 0) s.errors++;
    if (c.status == 0 && !c.stored) s.not_stored++;
    s.cycles += c.cycles;
    StatEntry e;
    e.queue = queue;
    e.accepted = cycle_;
    e.delta[kStatCompleted] = 1;
    e.delta[kStatErrors] = c.status != 0;
    e.delta[kStatNotStored] = c.status == 0 && !c.stored;
    e.delta[kStatCycles] = c.cycles;
    stat_accepted_.push_back(e);
  }

  if (!kInline) {
    // descriptor read requests
    if (top_->desc_rd_req_valid_o && top_->desc_rd_req_ready_i) {
      const auto& w = top_->desc_rd_req_o;
      uint64_t addr = get_bits(w, kBusReq.lsb("addr"), 64);
      int beats = get_bits(w, kBusReq.lsb("beats"), 13);
      int tag = get_bits(w, kBusReq.lsb("tag"), 9);
      int queue = tag >> 5;
      Queue& s = q_[queue];
      uint64_t offset = addr - s.desc_base;
      uint64_t ring_bytes = 64ull << s.desc_log2;
      stats_.expect(addr % 32 == 0 && beats >= 2 && beats <= 8 && beats % 2 == 0,
                    "read request shape");
      stats_.expect(offset < ring_bytes && offset + 32ull * beats <= ring_bytes,
                    "read request inside the ring");
      uint64_t slot_mask = std::min<uint64_t>(31, (1ull << s.desc_log2) - 1);
      stats_.expect(((offset / 64) & slot_mask) == (static_cast<uint64_t>(tag) & slot_mask),
                    "read tag slot");
      stats_.expect(get_bits(w, kBusReq.lsb("llrs"), 17) == 0, "llrs field zero");
      reads_.push_back({queue, addr, beats, tag, cycle_ + rand_int(2, 40)});
    }
    // completion write requests and data
    check_offers();
    if (top_->cpl_wr_req_valid_o && top_->cpl_wr_req_ready_i) {
      const auto& w = top_->cpl_wr_req_o;
      write_reqs_.push_back({get_bits(w, kBusReq.lsb("addr"), 64),
                             static_cast<int>(get_bits(w, kBusReq.lsb("tag"), 9))});
      take_write(true);
      stats_.expect(get_bits(w, kBusReq.lsb("beats"), 13) == 1, "completion write is one beat");
    }
    if (top_->cpl_wr_data_valid_o && top_->cpl_wr_data_ready_i) {
      std::array<uint32_t, 8> data;
      for (int i = 0; i < 8; i++)
        data[i] = get_bits(top_->cpl_wr_data_o, kWrData.lsb("data") + 32 * i, 32);
      uint32_t strb = get_bits(top_->cpl_wr_data_o, kWrData.lsb("strb"), 32);
      stats_.expect(get_bits(top_->cpl_wr_data_o, kWrData.lsb("last"), 1) == 1, "write last");
      write_data_.push_back({data, strb});
      take_write(false);
    }
  }

  if (top_->flush_free_o) {
    for (int q = 0; q < kQueues; q++) {
      if (!((top_->flush_free_o >> q) & 1u)) continue;
      Queue& s = q_[q];
      stats_.expect(s.flushing, "flush_free only while flushing");
      stats_.expect(s.to_complete.empty() && s.expect_cpl.empty(),
                    "flush_free after every fetched job completed");
      stats_.expect((top_->harq_idle_i >> q) & 1u, "flush_free only when harq idle");
      s.flush_free_seen++;
      flush_ending_ |= 1u << q;
    }
  }
}

// only the write stage presents a request and data, each until it is taken
void Bench::check_offers() {
  std::string at = " in cycle " + std::to_string(cycle_);
  if (top_->cpl_wr_req_valid_o) {
    int queue = get_bits(top_->cpl_wr_req_o, kBusReq.lsb("tag"), 9) >> 5;
    bool held = stat_write_ && stat_write_->req_at < 0;
    stats_.expect(held, "completion write request offered with none in the write stage" + at);
    if (held)
      stats_.expect(queue == stat_write_->queue,
                    "completion write request of queue " + std::to_string(queue) +
                        " while the write stage holds queue " +
                        std::to_string(stat_write_->queue) + at);
  }
  if (top_->cpl_wr_data_valid_o) {
    stats_.expect(stat_write_ && stat_write_->data_at < 0,
                  "completion write data offered with none in the write stage" + at);
  }
}

void Bench::take_write(bool request) {
  if (!stat_write_) return;
  int64_t& taken = request ? stat_write_->req_at : stat_write_->data_at;
  if (taken < 0) taken = static_cast<int64_t>(cycle_);
}

// the write stage takes an entry once it is empty or both parts of its entry are taken,
// the address stage follows it and the first stage follows the address stage; a count is
// read from the cycle after its entry leaves the first stage
void Bench::advance_stats() {
  bool write_free = !stat_write_ || (stat_write_->req_at >= 0 && stat_write_->data_at >= 0);
  bool freed_by_data = stat_write_ && write_free &&
                       stat_write_->data_at == static_cast<int64_t>(cycle_) &&
                       stat_write_->req_at < stat_write_->data_at;
  bool address_full = stat_address_.has_value();
  bool address_passes = !kInline && address_full && write_free;
  bool first_passes = stat_first_ && (kInline || !address_full || address_passes);

  if (!kInline && write_free && stat_write_) {
    if (stat_write_->req_at != stat_write_->data_at) split_writes_++;
    stat_write_.reset();
  }
  if (address_passes) {
    if (cycle_ > stat_address_->entered) address_held_++;
    stat_write_ = stat_address_;
    stat_write_->entered = cycle_ + 1;
    stat_address_.reset();
  }
  if (first_passes) {
    StatEntry& e = *stat_first_;
    Queue& s = q_[e.queue];
    for (int f = 0; f < kStatFields; f++) s.shown[f] += e.delta[f];
    s.last_accepted = e.accepted;
    s.last_left = cycle_;
    if (cycle_ > e.accepted + 1) {
      held_++;
      held_longest_ = std::max<uint64_t>(held_longest_, cycle_ - e.accepted - 1);
      if (address_full && freed_by_data) held_by_data_++;
    }
    if (!kInline) {
      stat_address_ = stat_first_;
      stat_address_->entered = cycle_ + 1;
    }
    stat_first_.reset();
  }

  // a completion accepted in this cycle enters the first stage in the next
  while (!stat_accepted_.empty()) {
    StatEntry& e = stat_accepted_.front();
    if (stat_first_) {
      if (!e.late_entry)
        stats_.expect(false, "completion of queue " + std::to_string(e.queue) +
                                 " accepted in cycle " + std::to_string(e.accepted) +
                                 " while the first stage stays full");
      e.late_entry = true;
      break;
    }
    stat_first_ = e;
    stat_first_->entered = cycle_ + 1;
    stat_accepted_.pop_front();
  }
}

void Bench::tick() {
  // a flush drops what was posted and not fetched; fetched jobs still arrive
  top_->flush_req_i = flush_pulse_;
  for (int q = 0; q < kQueues; q++) {
    if ((flush_pulse_ >> q) & 1u) {
      Queue& s = q_[q];
      s.flushing = true;
      s.flush_done = false;
      s.flush_set_at = cycle_;
      uint16_t fetched_end = get_bits(top_->queue_status_o[q], kStatus.lsb("desc_ci"), 16);
      while (!s.expect_order.empty() &&
             static_cast<int16_t>(s.expect_order.back() - fetched_end) >= 0) {
        s.expect_order.pop_back();
      }
    }
  }
  flush_pulse_ = 0;

  // event inputs
  top_->doorbell_valid_i = 0;
  top_->cpl_ci_valid_i = 0;
  // software rings the doorbell only after its descriptors are written
  if (!doorbells_.empty() && win_writes_[doorbells_.front().queue] == 0 && chance(50)) {
    const Doorbell& db = doorbells_.front();
    Queue& s = q_[db.queue];
    top_->doorbell_valid_i = 1;
    top_->doorbell_queue_i = db.queue;
    top_->doorbell_index_i = db.index;
    if (!s.flushing) {
      for (uint16_t i : db.posted) s.expect_order.push_back(i);
    }
    db_pending_[db.queue]--;
    stable_until_[db.queue] = cycle_ + 3;
    doorbells_.pop_front();
  } else if (!cpl_cis_.empty()) {
    top_->cpl_ci_valid_i = 1;
    top_->cpl_ci_queue_i = cpl_cis_.front().first;
    top_->cpl_ci_index_i = cpl_cis_.front().second;
    q_[cpl_cis_.front().first].cpl_ci = cpl_cis_.front().second;
    cpl_cis_.pop_front();
  }
  uint32_t idle_mask = 0;
  for (int q = 0; q < kQueues; q++) idle_mask |= (chance(harq_idle_pct_) ? 1u : 0u) << q;
  top_->harq_idle_i = idle_mask;
  if (chance(2)) err_irq_ ^= 1u << rand_int(0, kQueues - 1);
  top_->err_irq_i = err_irq_;
  drive_cfg();

  top_->desc_ready_i = chance(ready_pct_);

  // completions, oldest delivered job of a random queue
  top_->cpl_valid_i = 0;
  if (chance(cpl_pct_)) {
    int start = rand_int(0, kQueues - 1);
    for (int i = 0; i < kQueues; i++) {
      int q = (start + i) % kQueues;
      if (q_[q].to_complete.empty()) continue;
      auto& w = top_->cpl_i;
      for (int k = 0; k < 3; k++) w[k] = 0;
      put_bits(w, kCpl.lsb("tag"), 32, q_[q].to_complete.front().tag);
      put_bits(w, kCpl.lsb("status"), 5, chance(20) ? rand_int(1, 17) : 0);
      put_bits(w, kCpl.lsb("harq_stored"), 1, rand_int(0, 1));
      put_bits(w, kCpl.lsb("converged"), 1, rand_int(0, 1));
      put_bits(w, kCpl.lsb("iterations"), 5, rand_int(0, 31));
      put_bits(w, kCpl.lsb("queue"), 4, q);
      put_bits(w, kCpl.lsb("ring_index"), 16, rand_int(0, 0xffff));
      put_bits(w, kCpl.lsb("cycles"), 20, rand_int(0, (1 << 20) - 1));
      top_->cpl_valid_i = 1;
      break;
    }
  }

  if (!kInline) {
    top_->desc_rd_req_ready_i = chance(ready_pct_);
    // read data, one beat per cycle in request order
    top_->desc_rd_data_valid_i = 0;
    if (!reads_.empty() && reads_.front().due <= cycle_ && chance(80)) {
      const ReadBurst& r = reads_.front();
      auto& w = top_->desc_rd_data_i;
      for (int i = 0; i < 9; i++) w[i] = 0;
      uint64_t addr = r.addr + 32ull * read_beat_;
      Queue& s = q_[r.queue];
      uint16_t slot_index = static_cast<uint16_t>((addr - s.desc_base) / 64);
      // the ring position names the descriptor; find the posted one with that position
      const Posted* p = nullptr;
      for (auto& kv : s.ring) {
        if ((kv.first & ((1u << s.desc_log2) - 1)) == slot_index) p = &kv.second;
      }
      bool half = ((addr - s.desc_base) / 32) & 1;
      if (p) {
        for (int i = 0; i < 8; i++)
          put_bits(w, kRdData.lsb("data") + 32 * i, 32, p->raw[(half ? 8 : 0) + i]);
      }
      put_bits(w, kRdData.lsb("last"), 1, read_beat_ + 1 == r.beats);
      put_bits(w, kRdData.lsb("error"), 1, p && p->bus_error && chance(50) ? 1 : (p && p->bus_error && half));
      put_bits(w, kRdData.lsb("tag"), 9, r.tag);
      top_->desc_rd_data_valid_i = 1;
    }
    if (hold_writes_) {
      // request and data stall independently, for spells of up to 24 cycles
      if (req_stall_ == 0 && chance(12)) req_stall_ = rand_int(1, 24);
      if (data_stall_ == 0 && chance(12)) data_stall_ = rand_int(1, 24);
      top_->cpl_wr_req_ready_i = req_stall_ == 0 && chance(ready_pct_);
      top_->cpl_wr_data_ready_i = data_stall_ == 0 && chance(ready_pct_);
      if (req_stall_ > 0) req_stall_--;
      if (data_stall_ > 0) data_stall_--;
    } else {
      top_->cpl_wr_req_ready_i = chance(ready_pct_);
      top_->cpl_wr_data_ready_i = chance(ready_pct_);
    }
    top_->cpl_wr_rsp_valid_i = 0;
    if (!write_rsps_.empty() && write_rsps_.front().first <= cycle_) {
      top_->cpl_wr_rsp_valid_i = 1;
      top_->cpl_wr_rsp_i = (write_rsps_.front().second.second ? 1u << 9 : 0u) |
                           static_cast<uint32_t>(write_rsps_.front().second.first);
    }
  } else {
    // window accesses, one at a time
    top_->win_req_valid_i = 0;
    if (!win_waiting_ && !win_ops_.empty()) {
      win_cur_ = win_ops_.front();
      top_->win_req_valid_i = 1;
      top_->win_req_write_i = win_cur_.write;
      top_->win_req_addr_i = win_cur_.addr;
      top_->win_req_wdata_i = win_cur_.data;
    }
    top_->slot_lookup_queue_i = rand_int(0, kQueues - 1);
    top_->slot_lookup_slot_i = rand_int(0, 31);
  }

  // software catches up on a ring now and then
  if (auto_consume_ && cpl_cis_.empty() && chance(5)) {
    int q = rand_int(0, kQueues - 1);
    if (!((hold_mask_ >> q) & 1u) && q_[q].cpl_written != q_[q].cpl_ci) {
      // sometimes only part of the ring, which restarts the interrupt timer
      int behind = static_cast<uint16_t>(q_[q].cpl_written - q_[q].cpl_ci);
      int take = chance(50) ? behind : rand_int(1, behind);
      cpl_cis_.push_back({q, static_cast<uint16_t>(q_[q].cpl_ci + take)});
    }
  }

  top_->clk_i = 0;
  top_->eval();

  bool cpl_taken = top_->cpl_valid_i && top_->cpl_ready_o;
  sample_outputs(cpl_taken);
  check_irq();
  check_status();
  advance_stats();

  if (!kInline) {
    if (top_->desc_rd_data_valid_i && top_->desc_rd_data_ready_o) {
      read_beat_++;
      if (read_beat_ == reads_.front().beats) {
        read_beat_ = 0;
        reads_.pop_front();
      }
    }
    // a completion write lands when both its request and data have gone
    while (!write_reqs_.empty() && !write_data_.empty()) {
      WriteReq r = write_reqs_.front();
      auto d = write_data_.front();
      write_reqs_.pop_front();
      write_data_.pop_front();
      bool error = chance(err_pct_);
      stats_.expect(r.addr % 32 == 0, "completion write aligned");
      stats_.expect(d.second == 0xffffu || d.second == 0xffff0000u, "completion strobes");
      int half = d.second == 0xffffu ? 0 : 1;
      {
        const Queue& s = q_[r.tag >> 5];
        uint64_t offset = r.addr + 16ull * half - s.cpl_base;
        stats_.expect(offset < (16ull << s.cpl_log2),
                      "completion write of queue " + std::to_string(r.tag >> 5) + " inside its ring");
      }
      std::array<uint8_t, 16> entry{};
      for (int b = 0; b < 16; b++) entry[b] = (d.first[half * 4 + b / 4] >> (8 * (b % 4))) & 0xff;
      if (!error) host_cpl_[r.addr + 16 * half] = entry;
      write_rsps_.push_back({cycle_ + rand_int(1, 30), {r.tag, error}});
    }
    uint32_t want_cpl_err = 0;
    if (top_->cpl_wr_rsp_valid_i && write_rsps_.front().second.second)
      want_cpl_err = 1u << (write_rsps_.front().second.first >> 5);
    stats_.expect(top_->err_cpl_wr_o == want_cpl_err, "completion write error event");
    cpl_errors_seen_ += want_cpl_err != 0;
    if (top_->cpl_wr_rsp_valid_i) {
      int tag = write_rsps_.front().second.first;
      bool error = write_rsps_.front().second.second;
      write_rsps_.pop_front();
      int queue = tag >> 5;
      Queue& s = q_[queue];
      CplSent c = s.expect_cpl.front();
      s.expect_cpl.pop_front();
      uint64_t addr = s.cpl_base + 16ull * (s.cpl_written & ((1u << s.cpl_log2) - 1));
      if (error) {
        s.errors++;
        s.shown[kStatErrors]++;
      } else {
        auto it = host_cpl_.find(addr);
        stats_.expect(it != host_cpl_.end(), "completion written at its ring position");
        if (it != host_cpl_.end()) {
          auto& e = it->second;
          uint32_t w0 = e[0] | e[1] << 8 | e[2] << 16 | static_cast<uint32_t>(e[3]) << 24;
          uint32_t w1 = e[4] | e[5] << 8 | e[6] << 16 | static_cast<uint32_t>(e[7]) << 24;
          uint32_t w2 = e[8] | e[9] << 8 | e[10] << 16 | static_cast<uint32_t>(e[11]) << 24;
          uint32_t w3 = e[12] | e[13] << 8 | e[14] << 16 | static_cast<uint32_t>(e[15]) << 24;
          stats_.expect(w0 == c.tag, "completion tag");
          stats_.expect((w1 & 31) == static_cast<uint32_t>(c.status), "completion status");
          stats_.expect(((w1 >> 24) & 15) == static_cast<uint32_t>(queue), "completion queue");
          stats_.expect(((w1 >> 16) & 31) == static_cast<uint32_t>(c.iterations),
                        "completion iterations");
          stats_.expect(((w1 >> 11) & 1) == static_cast<uint32_t>(c.stored), "completion stored");
          stats_.expect((w2 & 0xffff) == c.index, "completion ring index");
          stats_.expect(w3 == static_cast<uint32_t>(c.cycles), "completion cycles");
          host_cpl_.erase(it);
        }
      }
      s.cpl_written++;
      if (auto_consume_ && !((hold_mask_ >> queue) & 1u) && chance(70))
        cpl_cis_.push_back({queue, s.cpl_written});
    }
  } else {
    // completions appear in the on-chip ring one cycle after acceptance
    for (int q = 0; q < kQueues; q++) {
      Queue& s = q_[q];
      uint16_t pi = get_bits(top_->queue_status_o[q], kStatus.lsb("cpl_pi"), 16);
      while (s.cpl_written != pi && !s.expect_cpl.empty()) {
        CplSent c = s.expect_cpl.front();
        s.expect_cpl.pop_front();
        uint32_t base = 0x20000u + 0x200u * q + 0x10u * (s.cpl_written & 31);
        win_ops_.push_front({false, base + 12, 0, 1, q, static_cast<uint32_t>(c.cycles)});
        win_ops_.push_front({false, base + 8, 0, 1, q, c.index});
        win_ops_.push_front({false, base + 0, 0, 1, q, c.tag});
        s.cpl_written++;
        if (auto_consume_ && !((hold_mask_ >> q) & 1u) && chance(70))
          cpl_cis_.push_back({q, s.cpl_written});
      }
      stats_.expect(s.cpl_written == pi, "queue " + std::to_string(q) + " cpl_pi");
    }
    if (win_waiting_ && top_->win_rsp_valid_o) {
      if (win_cur_.kind != 0) {
        stats_.expect(top_->win_rsp_rdata_o == win_cur_.expect,
                      std::string(win_cur_.kind == 1 ? "completion" : "descriptor") +
                          " window read at " + std::to_string(win_cur_.addr));
      }
      win_waiting_ = false;
    }
    if (top_->win_req_valid_i && top_->win_req_ready_o) {
      if (win_ops_.front().write) win_writes_[win_ops_.front().queue]--;
      win_ops_.pop_front();
      win_waiting_ = true;
    }
    // posted-slot lookup against the slots that have been stable for a few cycles
    {
      int q = top_->slot_lookup_queue_i;
      int slot = top_->slot_lookup_slot_i;
      Queue& s = q_[q];
      bool want = false;
      int gen = -1;
      // posted: index in [oldest not written, desc_pi) and not dropped by a flush
      bool known = !s.flushing && db_pending_[q] == 0 && cycle_ > stable_until_[q] &&
                   cycle_ > s.flush_clear_at;
      if (known) {
        uint16_t oldest = s.desc_pi;
        if (!s.expect_cpl.empty())
          oldest = s.expect_cpl.front().index;
        else if (!s.to_complete.empty())
          oldest = s.to_complete.front().index;
        else if (!s.expect_order.empty())
          oldest = s.expect_order.front();
        for (uint16_t i = oldest; i != s.desc_pi; i++) {
          if ((i & 31) == slot && s.ring.count(i)) {
            want = true;
            gen = s.ring[i].raw[7] & 0xff;
          }
        }
        stats_.expect(top_->slot_lookup_posted_o == want,
                      "posted lookup queue " + std::to_string(q) + " slot " +
                          std::to_string(slot) + " at " + std::to_string(cycle_));
        if (want) stats_.expect(top_->slot_lookup_gen_o == gen, "posted generation");
      }
    }
  }

  top_->clk_i = 1;
  top_->eval();
  for (int q = 0; q < kQueues; q++) {
    if ((flush_ending_ >> q) & 1u) {
      q_[q].flushing = false;
      q_[q].flush_done = true;
      q_[q].flush_clear_at = cycle_ + 1;
    }
  }
  flush_ending_ = 0;
  cycle_++;
}

// oldest descriptor of a queue whose completion is not yet written
uint16_t Bench::oldest_open(int q) {
  const Queue& s = q_[q];
  if (!s.expect_cpl.empty()) return s.expect_cpl.front().index;
  if (!s.to_complete.empty()) return s.to_complete.front().index;
  if (!s.expect_order.empty()) return s.expect_order.front();
  for (const auto& db : doorbells_) {
    if (db.queue == q && !db.posted.empty()) return db.posted.front();
  }
  return s.desc_pi;
}

int Bench::run() {
  top_->rst_ni = 0;
  top_->clk_i = 0;
  drive_cfg();
  top_->eval();
  for (int i = 0; i < 4; i++) {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }
  top_->rst_ni = 1;
  top_->eval();

  // ring geometry, interrupt settings
  for (int q = 0; q < kQueues; q++) {
    Queue& s = q_[q];
    s.desc_log2 = kInline ? 5 : rand_int(3, 6);
    s.cpl_log2 = kInline ? 5 : rand_int(2, 6);
    s.desc_base = (rng_() & 0x0000fffffffff000ull) | (static_cast<uint64_t>(q) << 8);
    s.cpl_base = (rng_() & 0x0000ffffffff0000ull) | (static_cast<uint64_t>(q) << 5);
    s.irq_count = std::vector<int>{0, 1, 2, 5, 40}[rand_int(0, 4)];
    s.irq_timer = std::vector<int>{0, 0, 10, 100}[rand_int(0, 3)];
  }
  q_[3].irq_count = 0;
  q_[3].irq_timer = 50;
  // a completion ring of one entry, so every entry shares position 0
  if (!kInline) q_[1].cpl_log2 = 0;

  auto ring_cap = [&](int q) { return kInline ? 32 : std::min(32, 1 << q_[q].desc_log2); };
  auto post_some = [&](int q, int most) {
    Queue& s = q_[q];
    int used = static_cast<uint16_t>(s.desc_pi - oldest_open(q));
    int room = ring_cap(q) - used;
    int count = std::min(room, rand_int(1, most));
    if (count > 0) post(q, count);
  };

  // random traffic on every queue
  err_pct_ = kInline ? 0 : 3;
  for (int round = 0; round < 300; round++) {
    post_some(rand_int(0, kQueues - 1), 6);
    settle(rand_int(0, 30));
  }
  run_until_idle(100000, "random traffic");

  // one queue stops reading completions: it stops, the others go on
  hold_mask_ = 1u << 3;
  for (int round = 0; round < 40; round++) {
    post_some(3, 8);
    post_some(4, 8);
    settle(20);
  }
  for (int i = 0; i < 200000 && (!win_ops_.empty() || !doorbells_.empty()); i++) tick();
  settle(500);
  post_some(3, 2);
  for (int i = 0; i < 200000 && (!win_ops_.empty() || !doorbells_.empty()); i++) tick();
  settle(200);
  stats_.expect(q_[4].expect_order.empty(), "queue 4 not held up by queue 3");
  {
    int cpl_size = kInline ? 32 : (1 << q_[3].cpl_log2);
    int unconsumed = static_cast<uint16_t>(q_[3].cpl_written - q_[3].cpl_ci);
    stats_.expect(unconsumed == cpl_size, "queue 3 completion ring filled exactly (" +
                                              std::to_string(unconsumed) + " of " +
                                              std::to_string(cpl_size) + ")");
    stats_.expect(!q_[3].expect_order.empty(), "queue 3 stopped with descriptors posted");
  }
  hold_mask_ = 0;
  for (int q = 0; q < kQueues; q++) cpl_cis_.push_back({q, q_[q].cpl_written});
  run_until_idle(100000, "completion ring released");

  // flush with fetched jobs, posted jobs and a doorbell during the flush
  {
    harq_idle_pct_ = 100;
    ready_pct_ = 20;
    cpl_pct_ = 10;
    post(5, ring_cap(5));
    settle(40);
    flush_pulse_ = 1u << 5;
    settle(1);
    post_some(5, 4);
    harq_idle_pct_ = 0;
    settle(200);
    stats_.expect(q_[5].flush_free_seen == 0, "no flush_free while harq busy");
    harq_idle_pct_ = 100;
    ready_pct_ = 80;
    cpl_pct_ = 50;
    run_until_idle(100000, "flush");
    settle(20);
    stats_.expect(q_[5].flush_free_seen == 1, "one flush_free per flush");
    stats_.expect(!q_[5].flushing && q_[5].flush_done, "flush done");
    // the queue runs normally after the flush
    post_some(5, 6);
    run_until_idle(100000, "after flush");
    // a second flush clears flush-done until it ends
    flush_pulse_ = 1u << 5;
    settle(30);
    stats_.expect(q_[5].flush_free_seen == 2, "second flush completes when idle");
  }

  // a disabled queue fetches nothing
  {
    q_[6].enabled = false;
    settle(5);
    uint16_t ci = get_bits(top_->queue_status_o[6], kStatus.lsb("desc_ci"), 16);
    post(6, 4);
    settle(200);
    uint16_t ci_after = get_bits(top_->queue_status_o[6], kStatus.lsb("desc_ci"), 16);
    stats_.expect(ci == ci_after, "disabled queue does not fetch");
    q_[6].enabled = true;
    run_until_idle(100000, "queue enabled again");
  }

  // long random run with back-pressure everywhere
  ready_pct_ = 50;
  for (int round = 0; round < 600; round++) {
    post_some(rand_int(0, kQueues - 1), 8);
    if (chance(3)) {
      int q = rand_int(0, kQueues - 1);
      if (!q_[q].flushing) flush_pulse_ = 1u << q;
    }
    settle(rand_int(0, 20));
  }
  ready_pct_ = 90;
  run_until_idle(200000, "long random run");
  settle(50);

  // completions offered in every cycle while the write engine stalls
  hold_writes_ = true;
  cpl_pct_ = 100;
  for (int round = 0; round < 400; round++) {
    post_some(rand_int(0, kQueues - 1), 8);
    settle(rand_int(0, 10));
  }
  run_until_idle(200000, "completion writes held up");
  hold_writes_ = false;
  cpl_pct_ = 50;
  settle(50);

  // the cases the checks above rely on did occur
  stats_.expect(timer_restarts_ > 0, "no partial consumption restarted an interrupt timer");
  if (!kInline) {
    stats_.expect(desc_errors_seen_ > 0, "no descriptor error event");
    stats_.expect(cpl_errors_seen_ > 0, "no completion write error event");
    stats_.expect(held_ > 0, "no completion held in the first stage");
    stats_.expect(held_by_data_ > 0, "no completion held by write data after the request");
    stats_.expect(address_held_ > 0, "no completion held in the address stage");
  } else {
    stats_.expect(top_->err_cpl_wr_o == 0 && top_->err_desc_rd_o == 0, "no bus error events inline");
  }
  std::printf("unit-queue_mgr: %u timer restarts, %llu descriptor and %llu completion write errors\n",
              static_cast<unsigned>(timer_restarts_), (unsigned long long)desc_errors_seen_,
              (unsigned long long)cpl_errors_seen_);
  std::printf("unit-queue_mgr: %llu completions held in the first stage, longest %llu cycles, "
              "%llu released by write data taken after the request, %llu held in the address "
              "stage, %llu writes with request and data in different cycles\n",
              (unsigned long long)held_, (unsigned long long)held_longest_,
              (unsigned long long)held_by_data_, (unsigned long long)address_held_,
              (unsigned long long)split_writes_);
  std::printf("unit-queue_mgr: S_COMPLETED read above the rule in %llu queue cycles and below it "
              "in %llu\n",
              (unsigned long long)stat_early_, (unsigned long long)stat_late_);

  top_->final();
  gdr_write_coverage(top_->contextp());
  std::printf("unit-queue_mgr: %llu checks, %llu mismatches (INLINE %d, seed %llu)\n",
              (unsigned long long)stats_.checks, (unsigned long long)stats_.mismatches,
              kInline ? 1 : 0, (unsigned long long)seed_);
  return (stats_.mismatches == 0 && stats_.checks > 0) ? 0 : 1;
}

// statistics counters driven past 2^16 and 2^17 on every queue
class CarryBench {
 public:
  explicit CarryBench(VerilatedContext* ctx) : top_(new Vgdr_queue_mgr(ctx)), rng_(4099) {}
  int run();

 private:
  // write errors are kept apart from the error completions because they are counted a
  // cycle earlier
  enum Counter { kCompleted, kErrors, kNotStored, kCycles, kWriteErrors, kCounters };
  static constexpr int kVisible = kWriteErrors;
  enum Kind { kKindError, kKindNotStored, kKindStored };

  // past 131,071 with room for the last burst
  static constexpr uint64_t kTarget = 0x20040;
  static constexpr int kRing = 32;
  static constexpr int kApproach = 12;
  static constexpr int kBurstMin = 24;
  static constexpr uint64_t kLimit = 40000000;

  struct Offer {
    int queue;
    Kind kind;
    int status;
    uint32_t cycles;
    bool write_error;
  };

  struct CarryQueue {
    int phase = 0;  // 0 errors, 1 not stored, 2 drain
    uint16_t desc_pi = 0;
    uint16_t cpl_ci = 0;
    uint16_t cpl_written = 0;
    uint16_t next_fetch = 0;
    int pending = 0;
    bool armed = false;
    uint64_t armed_at = 0;
    std::deque<bool> write_errors;  // error response of each completion write (look-aside)
    uint64_t count[kCounters] = {};  // events up to the previous edge
    uint64_t prev[kCounters] = {};   // events up to the edge before it
    uint64_t delta[kCounters] = {};  // events at this edge
    uint64_t changed_at[kVisible] = {};
    uint64_t crossing_at[kVisible] = {};
    bool crossing_open[kVisible] = {};
    bool crossing_dense_before[kVisible] = {};
    bool crossing_by_one[kVisible] = {};
    int crossings[kVisible] = {};
    int dense[kVisible] = {};
    int double_steps = 0;  // errors read across a boundary by two in one cycle
    uint32_t errors_seen = 0;
    int exact_carries = 0;  // cycles stepping from 0x...ffff by one, back to back
    uint64_t lag_one[kCounters] = {};
    uint64_t lag_two[kCounters] = {};
  };

  std::unique_ptr<Vgdr_queue_mgr> top_;
  std::mt19937_64 rng_;
  Stats stats_;
  CarryQueue q_[kQueues];
  uint64_t cycle_ = 0;
  int burst_ = -1;
  int burst_events_ = 0;
  int rr_cpl_ = 0;
  int rr_reg_ = 0;
  bool offered_ = false;
  Offer offer_{};
  uint64_t completions_ = 0;
  uint64_t stalls_ = 0;
  int field_lsb_[kVisible] = {};
  int cpl_pi_lsb_ = 0;

  std::deque<ReadBurst> reads_;
  int read_beat_ = 0;
  std::deque<int> write_tags_;
  int write_beats_ = 0;
  std::deque<std::pair<uint64_t, std::pair<int, bool>>> write_rsps_;

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(int pct) { return rand_int(0, 99) < pct; }

  uint32_t status_word(int q, int lsb) const {
    const auto& w = top_->queue_status_o[q];
    int shift = lsb % 32;
    uint64_t pair = w[lsb / 32];
    if (shift != 0) pair |= static_cast<uint64_t>(w[lsb / 32 + 1]) << 32;
    return static_cast<uint32_t>(pair >> shift);
  }
  static uint64_t visible(const uint64_t* counts, int counter) {
    return counts[counter] + (counter == kErrors ? counts[kWriteErrors] : 0);
  }
  bool near(const CarryQueue& s, int counter) const {
    uint64_t total = visible(s.count, counter);
    uint64_t low = total & 0xffff;
    return 0x10000 - low <= kApproach || (total >= 0x10000 && low < 4);
  }
  bool near_any(const CarryQueue& s) const {
    if (near(s, kCompleted)) return true;
    if (s.phase == 0) return near(s, kErrors);
    if (s.phase == 1) return near(s, kNotStored);
    return false;
  }
  bool done() const;
  int pick_queue();
  Offer make_offer(int queue);
  void drive_registers();
  void drive_bus();
  void sample();
  void check_counters();
  void apply_events();
  void tick();
};

bool CarryBench::done() const {
  for (const auto& s : q_) {
    if (s.phase < 2 || s.pending != 0 || s.next_fetch != s.desc_pi || s.cpl_written != s.desc_pi)
      return false;
  }
  return write_rsps_.empty() && write_tags_.empty();
}

// a queue near a carry waits until its jobs are all delivered and then completes them
// back to back, so the events on both sides of the boundary fall in consecutive cycles
int CarryBench::pick_queue() {
  if (burst_ >= 0) {
    CarryQueue& s = q_[burst_];
    if (s.pending > 0 && (burst_events_ < kBurstMin || near_any(s))) return burst_;
    if (near_any(s)) {
      s.armed = true;
      s.armed_at = cycle_;
    }
    burst_ = -1;
  }
  for (int q = 0; q < kQueues; q++) {
    CarryQueue& s = q_[q];
    if (s.armed && (s.pending >= kRing || cycle_ - s.armed_at > 4000)) {
      s.armed = false;
      burst_ = q;
      burst_events_ = 0;
      return q;
    }
  }
  for (int i = 0; i < kQueues; i++) {
    int q = (rr_cpl_ + i) % kQueues;
    CarryQueue& s = q_[q];
    if (s.pending == 0 || s.armed) continue;
    if (near_any(s)) {
      s.armed = true;
      s.armed_at = cycle_;
      continue;
    }
    rr_cpl_ = (q + 1) % kQueues;
    return q;
  }
  return -1;
}

CarryBench::Offer CarryBench::make_offer(int queue) {
  CarryQueue& s = q_[queue];
  Offer o;
  o.queue = queue;
  bool in_burst = burst_ == queue;
  int roll = rand_int(0, 99);
  if (s.phase == 0)
    o.kind = in_burst || roll < 90 ? kKindError : roll < 95 ? kKindNotStored : kKindStored;
  else if (s.phase == 1)
    o.kind = in_burst || roll < 90 ? kKindNotStored : roll < 95 ? kKindError : kKindStored;
  else
    o.kind = kKindStored;
  o.status = o.kind == kKindError ? rand_int(1, 17) : 0;
  // in the look-aside build half the completion writes of an errors burst fail, so the
  // count also steps by two across the boundary
  o.write_error = !kInline && in_burst && s.phase == 0 && chance(50);

  // engine cycles chosen against the running sum so its low half lands on and next to 0xffff
  uint32_t low = s.count[kCycles] & 0xffff;
  switch (rand_int(0, 7)) {
    case 0: o.cycles = rand_int(0, (1 << 20) - 1); break;
    case 1: o.cycles = (1 << 20) - 1; break;
    case 2: o.cycles = 0x10000 - low; break;
    case 3: o.cycles = 0xffff - low; break;
    case 4: o.cycles = 1; break;
    case 5: o.cycles = 0; break;
    case 6: o.cycles = 0xf0000 + ((0x10000 - low) & 0xffff); break;
    default: o.cycles = rand_int(1, 15); break;
  }
  return o;
}

// one register event per cycle: a consumer update or a doorbell, queues in turn
void CarryBench::drive_registers() {
  top_->doorbell_valid_i = 0;
  top_->cpl_ci_valid_i = 0;
  for (int i = 0; i < kQueues; i++) {
    int q = (rr_reg_ + i) % kQueues;
    CarryQueue& s = q_[q];
    if (s.cpl_written != s.cpl_ci) {
      top_->cpl_ci_valid_i = 1;
      top_->cpl_ci_queue_i = q;
      top_->cpl_ci_index_i = s.cpl_written;
      s.cpl_ci = s.cpl_written;
      rr_reg_ = (q + 1) % kQueues;
      return;
    }
    // the ring is kept at most full counted from the oldest completion not yet written
    uint16_t room = static_cast<uint16_t>(s.cpl_written + kRing - s.desc_pi);
    if (s.phase < 2 && room >= 4) {
      s.desc_pi = static_cast<uint16_t>(s.cpl_written + kRing);
      top_->doorbell_valid_i = 1;
      top_->doorbell_queue_i = q;
      top_->doorbell_index_i = s.desc_pi;
      rr_reg_ = (q + 1) % kQueues;
      return;
    }
  }
}

void CarryBench::drive_bus() {
  if (kInline) return;
  top_->desc_rd_req_ready_i = 1;
  top_->desc_rd_data_valid_i = 0;
  if (!reads_.empty() && reads_.front().due <= cycle_) {
    const ReadBurst& r = reads_.front();
    auto& w = top_->desc_rd_data_i;
    for (int i = 0; i < 9; i++) w[i] = 0;
    put_bits(w, kRdData.lsb("last"), 1, read_beat_ + 1 == r.beats);
    put_bits(w, kRdData.lsb("tag"), 9, r.tag);
    top_->desc_rd_data_valid_i = 1;
  }
  top_->cpl_wr_req_ready_i = 1;
  top_->cpl_wr_data_ready_i = 1;
  top_->cpl_wr_rsp_valid_i = 0;
  if (!write_rsps_.empty() && write_rsps_.front().first <= cycle_) {
    top_->cpl_wr_rsp_valid_i = 1;
    top_->cpl_wr_rsp_i = (write_rsps_.front().second.second ? 1u << 9 : 0u) |
                         static_cast<uint32_t>(write_rsps_.front().second.first);
  }
}

void CarryBench::sample() {
  // descriptors to the parser, in ring order per queue
  if (top_->desc_valid_o && top_->desc_ready_i) {
    int queue = top_->desc_jid_o >> 5;
    CarryQueue& s = q_[queue];
    stats_.expect(s.next_fetch != s.desc_pi, "descriptor delivered beyond the producer index");
    stats_.expect((top_->desc_jid_o & 31) == (s.next_fetch & 31u), "descriptor slot");
    stats_.expect(!top_->desc_error_o, "descriptor error flag");
    s.next_fetch++;
    s.pending++;
  }

  // completion accepted at this edge
  if (offered_ && top_->cpl_ready_o) {
    CarryQueue& s = q_[offer_.queue];
    s.delta[kCompleted]++;
    if (offer_.kind == kKindError) s.delta[kErrors]++;
    if (offer_.kind == kKindNotStored) s.delta[kNotStored]++;
    s.delta[kCycles] += offer_.cycles;
    s.pending--;
    if (!kInline) s.write_errors.push_back(offer_.write_error);
    if (burst_ == offer_.queue) burst_events_++;
    completions_++;
    offered_ = false;
  } else if (offered_ && burst_ == offer_.queue) {
    stalls_++;
  }

  if (kInline) {
    for (int q = 0; q < kQueues; q++) {
      q_[q].cpl_written = status_word(q, cpl_pi_lsb_) & 0xffff;
    }
    return;
  }

  if (top_->desc_rd_req_valid_o && top_->desc_rd_req_ready_i) {
    const auto& w = top_->desc_rd_req_o;
    int tag = get_bits(w, kBusReq.lsb("tag"), 9);
    reads_.push_back({tag >> 5, get_bits(w, kBusReq.lsb("addr"), 64),
                      static_cast<int>(get_bits(w, kBusReq.lsb("beats"), 13)), tag, cycle_ + 2});
  }
  if (top_->desc_rd_data_valid_i && top_->desc_rd_data_ready_o) {
    if (++read_beat_ == reads_.front().beats) {
      read_beat_ = 0;
      reads_.pop_front();
    }
  }
  if (top_->cpl_wr_req_valid_o && top_->cpl_wr_req_ready_i) {
    write_tags_.push_back(static_cast<int>(get_bits(top_->cpl_wr_req_o, kBusReq.lsb("tag"), 9)));
  }
  if (top_->cpl_wr_data_valid_o && top_->cpl_wr_data_ready_i) write_beats_++;
  while (!write_tags_.empty() && write_beats_ > 0) {
    int tag = write_tags_.front();
    write_tags_.pop_front();
    write_beats_--;
    CarryQueue& s = q_[tag >> 5];
    bool error = false;
    if (s.write_errors.empty()) {
      stats_.expect(false, "completion write with no completion accepted");
    } else {
      error = s.write_errors.front();
      s.write_errors.pop_front();
    }
    write_rsps_.push_back({cycle_ + 3, {tag, error}});
  }
  if (top_->cpl_wr_rsp_valid_i) {
    int tag = write_rsps_.front().second.first;
    CarryQueue& s = q_[tag >> 5];
    s.cpl_written++;
    if (write_rsps_.front().second.second) s.delta[kWriteErrors]++;
    write_rsps_.pop_front();
  }
}

// every counter of every queue is read in every cycle; the write engine never stalls, so a
// completion is counted from two edges after acceptance and a write error from the next edge
void CarryBench::check_counters() {
  static const char* const names[kVisible] = {"S_COMPLETED", "S_ERRORS", "S_HARQ_NOT_STORED",
                                              "S_CYCLES"};
  for (int q = 0; q < kQueues; q++) {
    CarryQueue& s = q_[q];
    for (int c = 0; c < kVisible; c++) {
      uint32_t seen = status_word(q, field_lsb_[c]);
      uint32_t after = static_cast<uint32_t>(s.count[c]);
      uint32_t before = static_cast<uint32_t>(s.prev[c]);
      uint32_t want = before;
      if (c == kErrors) {
        uint32_t late = static_cast<uint32_t>(s.prev[kWriteErrors]);
        uint32_t early = static_cast<uint32_t>(s.count[kWriteErrors]);
        want = before + early;
        if (after == before && early != late) {
          if (seen == after + early) s.lag_one[kWriteErrors]++;
          if (seen == after + late) s.lag_two[kWriteErrors]++;
        }
        if (early == late && after != before) {
          if (seen == after + early) s.lag_one[c]++;
          if (seen == before + early) s.lag_two[c]++;
        }
        if (seen - s.errors_seen == 2 && (seen >> 16) != (s.errors_seen >> 16)) s.double_steps++;
        s.errors_seen = seen;
      } else if (after != before) {
        if (seen == after) s.lag_one[c]++;
        if (seen == before) s.lag_two[c]++;
      }
      ++stats_.checks;
      if (seen == want) continue;
      if (stats_.mismatches < 25) {
        std::printf("mismatch: cycle %llu queue %d %s read 0x%08x, expected 0x%08x\n",
                    (unsigned long long)cycle_, q, names[c], seen, want);
      }
      ++stats_.mismatches;
    }
  }
}

void CarryBench::apply_events() {
  for (auto& s : q_) {
    for (int c = 0; c < kVisible; c++) {
      uint64_t delta = visible(s.delta, c);
      if (s.crossing_open[c] && s.crossing_at[c] + 1 == cycle_) {
        s.crossing_open[c] = false;
        if (s.crossing_dense_before[c] && delta != 0) {
          s.dense[c]++;
          if (c == kCycles && s.crossing_by_one[c]) s.exact_carries++;
        }
      }
      if (delta == 0) continue;
      uint64_t before = visible(s.count, c);
      uint64_t after = before + delta;
      if ((before >> 16) != (after >> 16)) {
        s.crossings[c]++;
        s.crossing_open[c] = true;
        s.crossing_at[c] = cycle_;
        s.crossing_dense_before[c] = s.changed_at[c] + 1 == cycle_;
        s.crossing_by_one[c] = delta == 1;
      }
      s.changed_at[c] = cycle_;
    }
    for (int c = 0; c < kCounters; c++) {
      s.prev[c] = s.count[c];
      s.count[c] += s.delta[c];
      s.delta[c] = 0;
    }
    if (s.phase == 0 && s.count[kErrors] >= kTarget) s.phase = 1;
    if (s.phase == 1 && s.count[kNotStored] >= kTarget) s.phase = 2;
  }
}

void CarryBench::tick() {
  drive_registers();
  if (!offered_) {
    int q = pick_queue();
    if (q >= 0) {
      offer_ = make_offer(q);
      offered_ = true;
    }
  }
  top_->cpl_valid_i = offered_;
  if (offered_) {
    auto& w = top_->cpl_i;
    for (int k = 0; k < 3; k++) w[k] = 0;
    put_bits(w, kCpl.lsb("status"), 5, offer_.status);
    put_bits(w, kCpl.lsb("harq_stored"), 1, offer_.kind == kKindStored);
    put_bits(w, kCpl.lsb("queue"), 4, offer_.queue);
    put_bits(w, kCpl.lsb("cycles"), 20, offer_.cycles);
  }
  drive_bus();

  top_->clk_i = 0;
  top_->eval();
  check_counters();
  sample();
  apply_events();

  top_->clk_i = 1;
  top_->eval();
  cycle_++;
}

int CarryBench::run() {
  static const char* const names[kCounters] = {"completed", "errors", "not stored", "cycles",
                                               "completion write errors"};
  static const char* const fields[kVisible] = {"completed", "errors", "harq_not_stored", "cycles"};
  for (int c = 0; c < kVisible; c++) field_lsb_[c] = kStatus.lsb(fields[c]);
  cpl_pi_lsb_ = kStatus.lsb("cpl_pi");

  for (int q = 0; q < kQueues; q++) {
    auto& w = top_->queue_cfg_i[q];
    for (int i = 0; i < 7; i++) w[i] = 0;
    put_bits(w, kCfg.lsb("enable"), 1, 1);
    put_bits(w, kCfg.lsb("desc_ring_log2"), 5, 5);
    put_bits(w, kCfg.lsb("cpl_ring_log2"), 5, 6);
    put_bits(w, kCfg.lsb("desc_base"), 64, static_cast<uint64_t>(q + 1) << 24);
    put_bits(w, kCfg.lsb("cpl_base"), 64, static_cast<uint64_t>(q + 1) << 32);
  }
  top_->flush_req_i = 0;
  top_->harq_idle_i = 0xffff;
  top_->err_irq_i = 0;
  top_->desc_ready_i = 1;
  top_->win_req_valid_i = 0;
  top_->slot_lookup_queue_i = 0;
  top_->slot_lookup_slot_i = 0;
  top_->desc_rd_req_ready_i = 0;
  top_->desc_rd_data_valid_i = 0;
  top_->cpl_wr_req_ready_i = 0;
  top_->cpl_wr_data_ready_i = 0;
  top_->cpl_wr_rsp_valid_i = 0;
  top_->doorbell_valid_i = 0;
  top_->cpl_ci_valid_i = 0;
  top_->cpl_valid_i = 0;

  top_->rst_ni = 0;
  top_->clk_i = 0;
  top_->eval();
  for (int i = 0; i < 4; i++) {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }
  top_->rst_ni = 1;
  top_->eval();
  // no register event in the two cycles after reset
  for (int i = 0; i < 3; i++) {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
  }

  while (!done() && cycle_ < kLimit) tick();
  stats_.expect(done(), "every queue reached its counts within " + std::to_string(kLimit) +
                            " cycles");
  for (int i = 0; i < 8; i++) tick();

  // final values, and the stimulus reached what the checks above rely on
  auto require = [&](bool ok, const std::string& what) {
    if (!ok) std::printf("failed: %s\n", what.c_str());
    stats_.expect(ok, what);
  };
  uint64_t crossings[kVisible] = {}, dense[kVisible] = {};
  uint64_t wraps = 0, lag_one[kCounters] = {}, lag_two[kCounters] = {};
  int double_steps = 0, exact_carries = 0;
  for (int q = 0; q < kQueues; q++) {
    CarryQueue& s = q_[q];
    std::string queue = "queue " + std::to_string(q) + " ";
    for (int c = 0; c < kCounters; c++) {
      lag_one[c] += s.lag_one[c];
      lag_two[c] += s.lag_two[c];
    }
    for (int c = 0; c < kVisible; c++) {
      uint32_t seen = status_word(q, field_lsb_[c]);
      require(seen == static_cast<uint32_t>(visible(s.count, c)), queue + "final " + names[c]);
      crossings[c] += s.crossings[c];
      dense[c] += s.dense[c];
    }
    for (int c : {kCompleted, kErrors, kNotStored}) {
      char text[160];
      std::snprintf(text, sizeof text, "%s%s crossed %d boundaries, %d back to back",
                    queue.c_str(), names[c], s.crossings[c], s.dense[c]);
      require(s.crossings[c] == s.dense[c], text);
    }
    require(s.count[kCompleted] > 0x3ffff, queue + "completed past 262,143");
    require(visible(s.count, kErrors) > 131071, queue + "errors past 131,071");
    require(s.count[kNotStored] > 131071, queue + "not stored past 131,071");
    require(s.dense[kCycles] >= 20, queue + "cycles crossed back to back 20 times");
    require(s.count[kCycles] >> 32 != 0, queue + "cycles wrapped at 2^32");
    wraps += s.count[kCycles] >> 32;
    double_steps += s.double_steps;
    exact_carries += s.exact_carries;
  }
  if (!kInline) require(double_steps > 0, "errors stepped by two across a boundary");
  require(exact_carries > 0, "cycles stepped by one from 0xffff back to back");

  std::printf("unit-queue_mgr-stats_carry: %llu cycles, %llu completions, %llu cycles of a "
              "burst not ready\n",
              (unsigned long long)cycle_, (unsigned long long)completions_,
              (unsigned long long)stalls_);
  for (int c = 0; c < kVisible; c++) {
    std::printf("unit-queue_mgr-stats_carry: %s crossed 64 Ki boundaries %llu times, %llu back "
                "to back\n",
                names[c], (unsigned long long)crossings[c], (unsigned long long)dense[c]);
  }
  std::printf("unit-queue_mgr-stats_carry: errors stepped by two across a boundary %d times, "
              "cycles by one from 0xffff %d times, cycles wrapped %llu times\n",
              double_steps, exact_carries, (unsigned long long)wraps);
  for (int c = 0; c < kCounters; c++) {
    std::printf("unit-queue_mgr-stats_carry: %s updates seen one edge after acceptance %llu "
                "times, two edges after %llu times\n",
                names[c], (unsigned long long)lag_one[c], (unsigned long long)lag_two[c]);
  }
  const CarryQueue& s0 = q_[0];
  std::printf("unit-queue_mgr-stats_carry: queue 0 ends at %llu completed, %llu errors, "
              "%llu not stored\n",
              (unsigned long long)s0.count[kCompleted],
              (unsigned long long)visible(s0.count, kErrors),
              (unsigned long long)s0.count[kNotStored]);

  top_->final();
  gdr_write_coverage(top_->contextp());
  std::printf("unit-queue_mgr-stats_carry: %llu checks, %llu mismatches (INLINE %d)\n",
              (unsigned long long)stats_.checks, (unsigned long long)stats_.mismatches,
              kInline ? 1 : 0);
  return (stats_.mismatches == 0 && stats_.checks > 0) ? 0 : 1;
}

// completion rings that software never consumes, each filled until the fetch rule holds it
class RingBench {
 public:
  RingBench(VerilatedContext* ctx, uint64_t seed)
      : top_(new Vgdr_queue_mgr(ctx)), rng_(seed), seed_(seed) {}
  int run();

 private:
  static constexpr uint64_t kLimit = 3000000;
  static constexpr uint64_t kHold = 4000;

  struct RingQueue {
    int desc_log2 = 5;
    int cpl_log2 = 5;
    uint64_t desc_base = 0;
    uint64_t cpl_base = 0;
    uint64_t desc_entries = 32;
    uint64_t cpl_entries = 32;
    uint64_t capacity = 32;  // unconsumed completions the ring may hold
    uint64_t ahead = 0;      // descriptors software keeps posted ahead of desc_ci
    uint64_t posted = 0;
    uint64_t fetched = 0;  // desc_ci, unwrapped
    uint16_t desc_ci = 0;
    uint64_t requested = 0;
    uint64_t delivered = 0;
    uint64_t landed = 0;
    uint64_t written = 0;
    std::deque<uint64_t> jobs;  // delivered, not yet completed
    std::vector<bool> held;     // positions holding an unconsumed entry
    uint64_t occupied = 0;
    int64_t first_written = -1;
  };

  struct Read {
    int queue;
    uint64_t first;
    int beats;
    int tag;
    uint64_t due;
  };

  struct Write {
    uint64_t addr;
    int tag;
  };

  std::unique_ptr<Vgdr_queue_mgr> top_;
  std::mt19937_64 rng_;
  uint64_t seed_;
  Stats stats_;
  RingQueue q_[kQueues];
  uint64_t cycle_ = 0;
  int rr_doorbell_ = 0;
  bool offered_ = false;
  int offer_queue_ = 0;

  std::deque<Read> reads_;
  int read_beat_ = 0;
  std::deque<Write> write_reqs_;
  std::deque<std::pair<std::array<uint32_t, 8>, uint32_t>> write_data_;
  std::deque<std::pair<uint64_t, int>> write_rsps_;  // due, tag

  int lsb_desc_ci_ = 0, lsb_cpl_pi_ = 0, lsb_cpl_ci_ = 0;
  std::set<std::pair<int, const char*>> shown_;

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(int pct) { return rand_int(0, 99) < pct; }

  // the first mismatch of each check of a queue is shown, repeats are only counted
  template <typename... Args>
  void check(bool ok, int queue, const char* format, Args... args) {
    ++stats_.checks;
    if (ok) return;
    ++stats_.mismatches;
    if (shown_.size() >= 40 || !shown_.insert({queue, format}).second) return;
    std::printf("mismatch: cycle %llu, queue %d ", (unsigned long long)cycle_, queue);
    std::printf(format, args...);
    std::printf("\n");
  }

  static uint32_t desc_tag(int queue, uint64_t index) {
    return static_cast<uint32_t>((static_cast<uint64_t>(queue) << 28) ^ (index * 0x9e3779b1u));
  }
  uint16_t status16(int queue, int lsb) {
    return static_cast<uint16_t>(get_bits(top_->queue_status_o[queue], lsb, 16));
  }
  void configure();
  void drive();
  void sample();
  void tick();
  bool full() const;
};

void RingBench::configure() {
  // completion ring log2 16, 15, 0 and one above 16, on queues picked by the seed
  struct Shape {
    int desc_log2;
    int cpl_log2;
  };
  const Shape shapes[] = {{16, 16}, {10, 15}, {0, 0}, {31, 31}};
  std::array<int, kQueues> order;
  for (int q = 0; q < kQueues; q++) order[q] = q;
  std::shuffle(order.begin(), order.end(), rng_);
  for (int q = 0; q < kQueues; q++) {
    RingQueue& s = q_[q];
    s.desc_base = (static_cast<uint64_t>(q + 1) << 32) | ((rng_() & 0xffffull) << 6);
    s.cpl_base = (static_cast<uint64_t>(q + 1) << 32) | 0x80000000ull | ((rng_() & 0x7ffull) << 5);
  }
  for (int i = 0; i < 4; i++) {
    RingQueue& s = q_[order[i]];
    s.desc_log2 = shapes[i].desc_log2;
    s.cpl_log2 = shapes[i].cpl_log2;
  }
  for (auto& s : q_) {
    s.desc_entries = 1ull << std::min(s.desc_log2, 16);
    s.cpl_entries = 1ull << std::min(s.cpl_log2, 16);
    // 16-bit indices cannot tell a full ring of 2^16 from an empty one
    s.capacity = std::min<uint64_t>(s.cpl_entries, 0xffff);
    s.ahead = 0;
    s.held.assign(s.cpl_entries, false);
  }
  for (int i = 0; i < 4; i++) {
    RingQueue& s = q_[order[i]];
    s.ahead = std::min<uint64_t>(s.desc_entries, 0xffff);
  }

  for (int q = 0; q < kQueues; q++) {
    const RingQueue& s = q_[q];
    auto& w = top_->queue_cfg_i[q];
    for (int i = 0; i < 7; i++) w[i] = 0;
    put_bits(w, kCfg.lsb("enable"), 1, 1);
    put_bits(w, kCfg.lsb("desc_ring_log2"), 5, s.desc_log2);
    put_bits(w, kCfg.lsb("cpl_ring_log2"), 5, s.cpl_log2);
    put_bits(w, kCfg.lsb("desc_base"), 64, s.desc_base);
    put_bits(w, kCfg.lsb("cpl_base"), 64, s.cpl_base);
    put_bits(w, kCfg.lsb("irq_count"), 8, 1);
    put_bits(w, kCfg.lsb("irq_timer"), 16, 0);
  }
}

bool RingBench::full() const {
  for (const auto& s : q_) {
    if (s.ahead == 0) continue;
    if (s.fetched < s.capacity || s.written < s.fetched) return false;
  }
  return write_rsps_.empty() && write_reqs_.empty() && write_data_.empty();
}

void RingBench::drive() {
  // software tops up one queue per cycle and never moves Q_CPL_CI
  top_->doorbell_valid_i = 0;
  top_->cpl_ci_valid_i = 0;
  for (int i = 0; i < kQueues; i++) {
    int q = (rr_doorbell_ + i) % kQueues;
    RingQueue& s = q_[q];
    if (s.ahead == 0 || s.posted - s.fetched >= s.ahead) continue;
    s.posted = s.fetched + s.ahead;
    top_->doorbell_valid_i = 1;
    top_->doorbell_queue_i = q;
    top_->doorbell_index_i = static_cast<uint16_t>(s.posted);
    rr_doorbell_ = (q + 1) % kQueues;
    break;
  }

  // parser and output packer, completions held until taken
  top_->desc_ready_i = chance(80);
  if (!offered_ && chance(70)) {
    int start = rand_int(0, kQueues - 1);
    for (int i = 0; i < kQueues; i++) {
      int q = (start + i) % kQueues;
      if (q_[q].jobs.empty()) continue;
      offered_ = true;
      offer_queue_ = q;
      auto& w = top_->cpl_i;
      for (int k = 0; k < 3; k++) w[k] = 0;
      put_bits(w, kCpl.lsb("tag"), 32, desc_tag(q, q_[q].jobs.front()));
      put_bits(w, kCpl.lsb("queue"), 4, q);
      put_bits(w, kCpl.lsb("cycles"), 20, rand_int(0, 1000));
      break;
    }
  }
  top_->cpl_valid_i = offered_;

  // descriptor reads, one beat per cycle in request order
  top_->desc_rd_req_ready_i = chance(80);
  top_->desc_rd_data_valid_i = 0;
  if (!reads_.empty() && reads_.front().due <= cycle_ && chance(80)) {
    const Read& r = reads_.front();
    auto& w = top_->desc_rd_data_i;
    for (int i = 0; i < 9; i++) w[i] = 0;
    if (read_beat_ % 2 == 0)
      put_bits(w, kRdData.lsb("data"), 32, desc_tag(r.queue, r.first + read_beat_ / 2));
    put_bits(w, kRdData.lsb("last"), 1, read_beat_ + 1 == r.beats);
    put_bits(w, kRdData.lsb("tag"), 9, r.tag);
    top_->desc_rd_data_valid_i = 1;
  }

  // completion write engine
  top_->cpl_wr_req_ready_i = chance(80);
  top_->cpl_wr_data_ready_i = chance(80);
  top_->cpl_wr_rsp_valid_i = 0;
  if (!write_rsps_.empty() && write_rsps_.front().first <= cycle_) {
    top_->cpl_wr_rsp_valid_i = 1;
    top_->cpl_wr_rsp_i = static_cast<uint32_t>(write_rsps_.front().second);
  }
}

void RingBench::sample() {
  // the fetch rule with a consumer index that stays at 0
  for (int q = 0; q < kQueues; q++) {
    RingQueue& s = q_[q];
    uint16_t ci = status16(q, lsb_desc_ci_);
    s.fetched += static_cast<uint16_t>(ci - s.desc_ci);
    s.desc_ci = ci;
    check(s.fetched <= s.capacity, q,
          "desc_ci reached %llu with %llu completions written and none consumed, but its "
          "completion ring holds %llu",
          (unsigned long long)s.fetched, (unsigned long long)s.written,
          (unsigned long long)s.capacity);
    check(s.fetched <= s.posted, q, "fetched past its producer index");
    check(status16(q, lsb_cpl_pi_) == static_cast<uint16_t>(s.written), q,
          "cpl_pi %u after %llu write responses", status16(q, lsb_cpl_pi_),
          (unsigned long long)s.written);
    check(status16(q, lsb_cpl_ci_) == 0, q, "cpl_ci moved");

    // the interrupt is set by the first entry and held while entries are unconsumed
    bool want = s.first_written >= 0 && cycle_ >= static_cast<uint64_t>(s.first_written) + 2;
    bool got = (top_->irq_o >> q) & 1u;
    check(got == want, q, "irq %d with %llu completions written and none consumed",
          got ? 1 : 0, (unsigned long long)s.written);
  }

  if (top_->desc_rd_req_valid_o && top_->desc_rd_req_ready_i) {
    const auto& w = top_->desc_rd_req_o;
    uint64_t addr = get_bits(w, kBusReq.lsb("addr"), 64);
    int beats = static_cast<int>(get_bits(w, kBusReq.lsb("beats"), 13));
    int tag = static_cast<int>(get_bits(w, kBusReq.lsb("tag"), 9));
    int q = tag >> 5;
    RingQueue& s = q_[q];
    uint64_t count = beats / 2;
    check(beats >= 2 && beats <= 8 && beats % 2 == 0, q, "read of %d beats", beats);
    check(addr == s.desc_base + 64 * (s.requested % s.desc_entries), q,
          "read of descriptor %llu at 0x%llx", (unsigned long long)s.requested,
          (unsigned long long)addr);
    check(static_cast<uint64_t>(tag & 31) == (s.requested & 31), q, "read tag %d", tag);
    check(s.requested + count <= s.capacity, q,
          "read descriptors %llu to %llu while %llu completions are written and none consumed, "
          "but its completion ring holds %llu",
          (unsigned long long)s.requested + 1, (unsigned long long)(s.requested + count),
          (unsigned long long)s.written, (unsigned long long)s.capacity);
    check(s.requested + count - s.written <= 32, q, "has more than 32 jobs in flight");
    reads_.push_back({q, s.requested, beats, tag, cycle_ + rand_int(2, 12)});
    s.requested += count;
  }
  if (top_->desc_rd_data_valid_i && top_->desc_rd_data_ready_o) {
    if (++read_beat_ == reads_.front().beats) {
      read_beat_ = 0;
      reads_.pop_front();
    }
  }

  if (top_->desc_valid_o && top_->desc_ready_i) {
    int q = top_->desc_jid_o >> 5;
    RingQueue& s = q_[q];
    check(s.delivered < s.requested, q, "delivered a descriptor it did not read");
    check(static_cast<uint64_t>(top_->desc_jid_o & 31) == (s.delivered & 31), q,
          "descriptor slot");
    check(get_bits(top_->desc_o, kDesc.lsb("tag"), 32) == desc_tag(q, s.delivered), q,
          "descriptor %llu tag", (unsigned long long)s.delivered);
    s.jobs.push_back(s.delivered);
    s.delivered++;
  }

  if (offered_ && top_->cpl_ready_o) {
    q_[offer_queue_].jobs.pop_front();
    offered_ = false;
  }

  if (top_->cpl_wr_req_valid_o && top_->cpl_wr_req_ready_i) {
    const auto& w = top_->cpl_wr_req_o;
    int tag = static_cast<int>(get_bits(w, kBusReq.lsb("tag"), 9));
    check(get_bits(w, kBusReq.lsb("beats"), 13) == 1, tag >> 5, "completion write of one beat");
    write_reqs_.push_back({get_bits(w, kBusReq.lsb("addr"), 64), tag});
  }
  if (top_->cpl_wr_data_valid_o && top_->cpl_wr_data_ready_i) {
    std::array<uint32_t, 8> data;
    for (int i = 0; i < 8; i++)
      data[i] = get_bits(top_->cpl_wr_data_o, kWrData.lsb("data") + 32 * i, 32);
    write_data_.push_back({data, static_cast<uint32_t>(
                                     get_bits(top_->cpl_wr_data_o, kWrData.lsb("strb"), 32))});
  }

  // a write lands once its request and data have both gone
  while (!write_reqs_.empty() && !write_data_.empty()) {
    Write r = write_reqs_.front();
    auto d = write_data_.front();
    write_reqs_.pop_front();
    write_data_.pop_front();
    int q = r.tag >> 5;
    RingQueue& s = q_[q];
    int half = d.second == 0xffff0000u ? 1 : 0;
    check(d.second == 0xffffu || d.second == 0xffff0000u, q, "completion strobes");
    uint64_t offset = r.addr - s.cpl_base;
    uint64_t position = offset / 32 * 2 + half;
    uint64_t index = s.landed;
    check(offset % 32 == 0 && position < s.cpl_entries, q,
          "completion %llu written at 0x%llx, outside its ring", (unsigned long long)index + 1,
          (unsigned long long)r.addr);
    check(position == index % s.cpl_entries, q, "completion %llu written at position %llu",
          (unsigned long long)index + 1, (unsigned long long)position);
    if (position < s.cpl_entries) {
      check(!s.held[position], q,
            "completion %llu written at position %llu over an unconsumed entry",
            (unsigned long long)index + 1, (unsigned long long)position);
      if (!s.held[position]) s.occupied++;
      s.held[position] = true;
    }
    check(d.first[half * 4] == desc_tag(q, index), q, "completion %llu tag",
          (unsigned long long)index + 1);
    check((d.first[half * 4 + 2] & 0xffff) == (index & 0xffff), q,
          "completion %llu ring index %u", (unsigned long long)index + 1,
          d.first[half * 4 + 2] & 0xffff);
    s.landed++;
    uint64_t due = cycle_ + rand_int(1, 30);
    if (!write_rsps_.empty()) due = std::max(due, write_rsps_.back().first);
    write_rsps_.push_back({due, r.tag});
  }

  if (top_->cpl_wr_rsp_valid_i) {
    RingQueue& s = q_[write_rsps_.front().second >> 5];
    if (s.first_written < 0) s.first_written = static_cast<int64_t>(cycle_);
    s.written++;
    write_rsps_.pop_front();
  }
}

void RingBench::tick() {
  drive();
  top_->clk_i = 0;
  top_->eval();
  sample();
  top_->clk_i = 1;
  top_->eval();
  cycle_++;
}

int RingBench::run() {
  if (kInline) {
    std::printf("cpl_ring: the completion ring size applies to the look-aside build only\n");
    return 2;
  }
  lsb_desc_ci_ = kStatus.lsb("desc_ci");
  lsb_cpl_pi_ = kStatus.lsb("cpl_pi");
  lsb_cpl_ci_ = kStatus.lsb("cpl_ci");
  configure();
  top_->flush_req_i = 0;
  top_->harq_idle_i = 0xffff;
  top_->err_irq_i = 0;
  top_->win_req_valid_i = 0;
  top_->slot_lookup_queue_i = 0;
  top_->slot_lookup_slot_i = 0;
  top_->doorbell_valid_i = 0;
  top_->cpl_ci_valid_i = 0;
  top_->cpl_valid_i = 0;
  top_->desc_rd_req_ready_i = 0;
  top_->desc_rd_data_valid_i = 0;
  top_->cpl_wr_req_ready_i = 0;
  top_->cpl_wr_data_ready_i = 0;
  top_->cpl_wr_rsp_valid_i = 0;

  top_->rst_ni = 0;
  top_->clk_i = 0;
  top_->eval();
  for (int i = 0; i < 4; i++) {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }
  top_->rst_ni = 1;
  top_->eval();

  // fill, then hold with descriptors still posted
  while (!full() && cycle_ < kLimit) tick();
  bool filled = full();
  uint64_t full_at = cycle_;
  for (uint64_t i = 0; i < kHold; i++) tick();

  for (int q = 0; q < kQueues; q++) {
    RingQueue& s = q_[q];
    if (s.ahead == 0) {
      check(s.requested == 0 && s.written == 0, q, "fetched with nothing posted");
      continue;
    }
    check(s.fetched == s.capacity && s.requested == s.capacity && s.delivered == s.capacity, q,
          "fetched %llu, read %llu and delivered %llu, but its completion ring holds %llu",
          (unsigned long long)s.fetched, (unsigned long long)s.requested,
          (unsigned long long)s.delivered, (unsigned long long)s.capacity);
    check(s.written == s.capacity && s.occupied == s.capacity, q,
          "wrote %llu completions to %llu positions, but its completion ring holds %llu",
          (unsigned long long)s.written, (unsigned long long)s.occupied,
          (unsigned long long)s.capacity);
    check(s.posted > s.fetched, q, "stopped with no descriptor posted");
    if (s.cpl_entries == 0x10000)
      check(s.posted > 0x10000, q, "posted only %llu descriptors", (unsigned long long)s.posted);
    std::printf("cpl_ring: queue %d, completion ring log2 %d of %llu entries, %llu descriptors "
                "posted, %llu fetched, %llu completions written\n",
                q, s.cpl_log2, (unsigned long long)s.cpl_entries, (unsigned long long)s.posted,
                (unsigned long long)s.fetched, (unsigned long long)s.written);
  }
  ++stats_.checks;
  if (filled) {
    std::printf("cpl_ring: rings full in cycle %llu, held for %llu cycles\n",
                (unsigned long long)full_at, (unsigned long long)kHold);
  } else {
    std::printf("mismatch: the rings were not full within %llu cycles\n",
                (unsigned long long)kLimit);
    ++stats_.mismatches;
  }

  top_->final();
  gdr_write_coverage(top_->contextp());
  std::printf("cpl_ring: %llu checks, %llu mismatches (INLINE %d, seed %llu)\n",
              (unsigned long long)stats_.checks, (unsigned long long)stats_.mismatches,
              kInline ? 1 : 0, (unsigned long long)seed_);
  return (stats_.mismatches == 0 && stats_.checks > 0) ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  uint64_t seed = 777;
  std::string seed_arg = ctx->commandArgsPlusMatch("seed=");
  if (!seed_arg.empty()) seed = std::strtoull(seed_arg.c_str() + 6, nullptr, 10);
  std::string test = ctx->commandArgsPlusMatch("case=");
  if (test == "+case=stats_carry") {
    CarryBench bench(ctx.get());
    return bench.run();
  }
  if (test == "+case=cpl_ring") {
    RingBench bench(ctx.get(), seed);
    return bench.run();
  }
  if (!test.empty()) {
    std::fprintf(stderr, "unknown %s\n", test.c_str());
    return 2;
  }
  Bench bench(ctx.get(), seed);
  return bench.run();
}
