#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <limits>
#include <set>
#include <string>
#include <vector>

#include "gdr_regs.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

constexpr int kHarqQueues = 2;
constexpr int kRunningQueues = 4;
constexpr int kCplRing = 32;
constexpr int kLargestSlotLimit = 8;
constexpr int kQuotaRestored = 256;
constexpr int kRvOrder[] = {0, 2, 3};

// A register write is taken to reach every decision within this many cycles
// of its bus response, so the value before it stays possible that long.
constexpr uint64_t kWriteReach = 16;
// A completion is taken to reach the producer index within this many cycles
// of leaving the packer, at the harness's default AXI latency.
constexpr uint64_t kCompletionPath = 400;

std::string text(const std::set<int>& values) {
  std::string out = "{";
  for (int value : values) {
    out += (out.size() > 1 ? ", " : "") + std::to_string(value);
  }
  return out + "}";
}

// values written to one register of one queue, in order
class History {
 public:
  void write(uint64_t cycle, int value) { writes_.push_back({cycle, value}); }
  int current() const { return writes_.back().value; }
  uint64_t last_write() const { return writes_.back().cycle; }
  int largest() const {
    int most = 0;
    for (const Write& write : writes_) {
      most = std::max(most, write.value);
    }
    return most;
  }

  // every value that may apply to a decision made between first and last
  std::set<int> values(uint64_t first, uint64_t last) const {
    std::set<int> out;
    for (size_t i = 0; i < writes_.size(); i++) {
      const uint64_t from = i == 0 ? 0 : writes_[i].cycle;
      const uint64_t to = i + 1 < writes_.size() ? writes_[i + 1].cycle + kWriteReach
                                                 : std::numeric_limits<uint64_t>::max();
      if (from <= last && to >= first) {
        out.insert(writes_[i].value);
      }
    }
    return out;
  }

 private:
  struct Write {
    uint64_t cycle;
    int value;
  };
  std::vector<Write> writes_;
};

// transmitter side of one HARQ process
struct Sender {
  const TransportBlock* tb = nullptr;
  bool ndi = true;
  int sent = 0;
  int length = 0;
};

// stored chain of one HARQ process, as the completions report it
struct Chain {
  bool ndi = false;
  int blocks = 0;
  int pages = 0;
};

struct Running {
  int queue = 0;
  bool harq = false;
  std::vector<int> batch;
  std::vector<uint64_t> seen;
  uint64_t completed = 0;
  uint64_t next_post = 0;
  uint64_t restore_slots_at = 0;
  uint64_t restore_cap_at = 0;
  History slot_limit;
  History quota;
  History iter_cap;

  // producer index once a zero slot limit has settled
  bool zero_settled = false;
  uint64_t zero_base = 0;

  std::vector<Sender> senders = std::vector<Sender>(gdr::kHarqProcs);
  std::vector<Chain> chains = std::vector<Chain>(gdr::kHarqProcs);
  int used = 0;
};

struct Counts {
  int cap_exact = 0;
  int cap_set = 0;
  int err_iter = 0;
  int quota_exact_grant = 0;
  int quota_exact_refusal = 0;
  int quota_set_grant = 0;
  int quota_set_refusal = 0;
  int combined = 0;
  int combined_over_quota = 0;
  int zero_windows = 0;
  int zero_most = 0;
  int page_checks = 0;
  int writes = 0;
  int back_to_back = 0;
};

class ConfigWrites {
 public:
  explicit ConfigWrites(TestBench& bench) : bench_(bench), env_(bench.env), rng_(bench.rng) {}

  void run();

 private:
  void require(bool condition, const std::string& what) {
    if (!condition) {
      env_.sim().fail(what);
    }
  }

  void setup();
  void post(Running& running);
  void watch(Running& running);
  void retire(Running& running);
  void check_pages();
  void write_burst();
  void write_one();
  void restore_due();
  void set_slot_limit(Running& running, int value);
  void set_quota(Running& running, int value);
  void set_iter_cap(Running& running, int value);
  void toggle_idle();
  void read_back(uint32_t addr, uint32_t mask, uint32_t want);
  gdr::Completion read_completion(int queue, uint64_t count);
  void apply_cap(Running& running, Job& job, const gdr::Completion& cpl, uint64_t seen);
  void account_harq(Running& running, const Job& job, const gdr::Completion& cpl, uint64_t seen,
                    int& freed_in_batch);
  bool open_harq_batch() const;

  TestBench& bench_;
  Env& env_;
  Rng& rng_;
  std::vector<Running> running_ = std::vector<Running>(kRunningQueues);
  std::vector<bool> idle_enabled_ = std::vector<bool>(kQueues, false);
  const TransportBlock* plain_tb_ = nullptr;
  std::vector<const TransportBlock*> harq_shapes_;
  Counts counts_;
  bool writing_ = true;
};

void ConfigWrites::setup() {
  env_.start();
  // the scoreboard's own quota checks take the quota at the completion,
  // so they are replaced here by checks over the quotas of each job's window
  env_.strict_harq = false;
  for (int q = 0; q < kRunningQueues; q++) {
    Running& running = running_[static_cast<size_t>(q)];
    running.queue = q;
    running.harq = q < kHarqQueues;
    QueueSetup setup;
    setup.weight = rng_.uniform(1, 3);
    setup.slot_limit = rng_.uniform(2, kLargestSlotLimit);
    setup.harq_quota = running.harq ? rng_.uniform(2, 12) : 0;
    setup.iter_cap = 31;
    env_.setup_queue(q, setup);
    env_.harq().set_quota(q, 16383);
    const uint64_t now = env_.sim().cycle();
    running.slot_limit.write(now, setup.slot_limit);
    running.quota.write(now, setup.harq_quota);
    running.iter_cap.write(now, setup.iter_cap);
    running.next_post = now + static_cast<uint64_t>(rng_.uniform(0, 500));
  }
  for (int q = kRunningQueues; q < kQueues; q++) {
    QueueSetup setup;
    setup.enable = rng_.chance(0.5);
    setup.harq_quota = 0;
    env_.setup_queue(q, setup);
    idle_enabled_[static_cast<size_t>(q)] = setup.enable;
  }

  plain_tb_ = &bench_.tb_for_zc(2, 16, 1);
  // one, two and three pages per code block
  for (int zc : {16, 64, 112}) {
    const TransportBlock& tb = bench_.tb_for_zc(2, zc, 1);
    require(tb.seg.zc == zc, "no BG2 transport block of lifting size " + std::to_string(zc));
  }
}

void ConfigWrites::post(Running& running) {
  const int q = running.queue;
  running.batch.clear();
  running.seen.clear();
  JobFields fields;
  fields.et_en = false;
  if (!running.harq) {
    fields.harq_en = false;
    Transmission tx;
    tx.qm = 2;
    tx.e = e_for_rate(*plain_tb_, 0.5, 2);
    const int count = rng_.uniform(4, 12);
    for (int i = 0; i < count; i++) {
      fields.iter_limit = rng_.uniform(1, 4);
      running.batch.push_back(env_.submit(bench_.make_job(q, *plain_tb_, 0, tx, fields), false));
    }
  } else {
    // one job per process, so every transport-block end of a process is
    // served before its next job is posted
    std::vector<int> procs(gdr::kHarqProcs);
    for (int p = 0; p < gdr::kHarqProcs; p++) {
      procs[static_cast<size_t>(p)] = p;
    }
    for (int i = gdr::kHarqProcs - 1; i > 0; i--) {
      std::swap(procs[static_cast<size_t>(i)], procs[static_cast<size_t>(rng_.uniform(0, i))]);
    }
    const int count = rng_.uniform(3, 8);
    for (int i = 0; i < count; i++) {
      const int p = procs[static_cast<size_t>(i)];
      Sender& sender = running.senders[static_cast<size_t>(p)];
      if (sender.tb == nullptr || sender.sent >= sender.length) {
        sender.tb = &bench_.tb_for_zc(2, rng_.pick(std::vector<int>{16, 64, 112}), 1);
        sender.ndi = !sender.ndi;
        sender.sent = 0;
        sender.length = rng_.uniform(1, 3);
      }
      Transmission tx;
      tx.rv = kRvOrder[sender.sent];
      tx.qm = 2;
      tx.e = e_for_rate(*sender.tb, 0.8, 2);
      tx.snr_db = 1.0 + 2.0 * rng_.real();
      sender.sent++;
      fields.harq_en = true;
      fields.harq_proc = p;
      fields.ndi = sender.ndi;
      fields.iter_limit = rng_.uniform(2, 6);
      running.batch.push_back(env_.submit(bench_.make_job(q, *sender.tb, 0, tx, fields), false));
      if (rng_.chance(0.25)) {
        env_.doorbell(q);
      }
    }
  }
  env_.doorbell(q);
  running.seen.assign(running.batch.size(), 0);
}

gdr::Completion ConfigWrites::read_completion(int queue, uint64_t count) {
  const uint32_t q = static_cast<uint32_t>(queue);
  const uint32_t position = static_cast<uint32_t>(count % kCplRing);
  uint8_t raw[gdr::kCplBytes];
  if (env_.look_aside()) {
    const uint64_t base = static_cast<uint64_t>(env_.read_reg(GDR_REG_Q_CPL_BASE_LO(q))) |
                          (static_cast<uint64_t>(env_.read_reg(GDR_REG_Q_CPL_BASE_HI(q))) << 32);
    env_.host_memory().read(base + 16u * position, raw, sizeof(raw));
  } else {
    for (uint32_t word = 0; word < 4; word++) {
      const uint32_t value = env_.read_reg(GDR_CPL_WINDOW(q, position, word));
      for (int byte = 0; byte < 4; byte++) {
        raw[4 * word + static_cast<uint32_t>(byte)] = static_cast<uint8_t>(value >> (8 * byte));
      }
    }
  }
  return gdr::unpack_completion(raw);
}

// producer index, the zero slot-limit bound, and the batch once complete
void ConfigWrites::watch(Running& running) {
  if (running.batch.empty()) {
    return;
  }
  const uint32_t q = static_cast<uint32_t>(running.queue);
  const uint16_t pi = static_cast<uint16_t>(env_.read_reg(GDR_REG_Q_CPL_PI(q)) & 0xffffu);
  const uint64_t now = env_.sim().cycle();
  const uint64_t visible =
      running.completed + static_cast<uint16_t>(pi - static_cast<uint16_t>(running.completed));
  require(visible <= running.completed + running.batch.size(),
          "queue " + std::to_string(q) + " producer index " + std::to_string(pi) + " passes the " +
              std::to_string(running.batch.size()) + " jobs posted after completion " +
              std::to_string(running.completed));
  for (uint64_t i = 0; i < visible - running.completed; i++) {
    if (running.seen[i] == 0) {
      running.seen[i] = now;
    }
  }

  // Jobs holding a slot when the limit drops to zero may still complete, and
  // no queue holds more slots than the largest limit it was given. Any other
  // completion of the queue needs a dispatch the limit forbids.
  if (running.slot_limit.current() == 0 && now >= running.slot_limit.last_write() + kCompletionPath) {
    if (!running.zero_settled) {
      running.zero_settled = true;
      running.zero_base = visible;
      counts_.zero_windows++;
    }
    const uint64_t advance = visible - running.zero_base;
    counts_.zero_most = std::max(counts_.zero_most, static_cast<int>(advance));
    require(advance <= static_cast<uint64_t>(running.slot_limit.largest()),
            "queue " + std::to_string(q) + " completed " + std::to_string(advance) + " jobs between cycle " +
                std::to_string(running.slot_limit.last_write() + kCompletionPath) + " and " +
                std::to_string(now) + " with Q_SLOT_LIMIT 0 since cycle " +
                std::to_string(running.slot_limit.last_write()) + ", at most " +
                std::to_string(running.slot_limit.largest()) + " held slots were possible");
  }

  // the producer index cannot move while every posted job has completed, so
  // the entries read here are exactly the ones the scoreboard will take
  if (visible == running.completed + running.batch.size()) {
    retire(running);
  }
}

// The parse that takes Q_ITER_CAP lies somewhere between the doorbell and the
// completion, so every cap of that window is allowed. With early termination
// off the iterations name the limit that applied, and the model is given that
// limit so that every other field is still checked exactly.
void ConfigWrites::apply_cap(Running& running, Job& job, const gdr::Completion& cpl, uint64_t seen) {
  const std::set<int> caps = running.iter_cap.values(job.doorbell, seen);
  std::set<int> limits;
  for (int cap : caps) {
    limits.insert(std::min(job.desc.iter_limit, cap));
  }
  int applied = -1;
  if (cpl.status == gdr::kStErrIter) {
    applied = 0;
    counts_.err_iter++;
  } else if (cpl.status == gdr::kStOk) {
    applied = cpl.iterations;
  }
  if (applied < 0) {
    return;
  }
  require(limits.count(applied) != 0,
          "queue " + std::to_string(running.queue) + " tag " + hex(job.desc.tag) + " iteration limit " +
              std::to_string(job.desc.iter_limit) + ", Q_ITER_CAP values " + text(caps) + " from cycle " +
              std::to_string(job.doorbell) + " to " + std::to_string(seen) + ", completed with status " +
              std::to_string(cpl.status) + " after " + std::to_string(cpl.iterations) +
              " iterations, allowed limits " + text(limits));
  (limits.size() == 1 ? counts_.cap_exact : counts_.cap_set)++;
  job.desc.iter_limit = applied;
}

// The grant is exact when one quota covers the job's window and no earlier
// job of its batch freed a chain, whose transport-block end may fall either
// side of the decision. Otherwise it is checked against the allowed set. A
// refused block completes OK with the HARQ-stored flag clear, as the model
// expects.
void ConfigWrites::account_harq(Running& running, const Job& job, const gdr::Completion& cpl,
                                uint64_t seen, int& freed_in_batch) {
  if (!job.desc.harq_en || cpl.status != gdr::kStOk) {
    return;
  }
  Chain& chain = running.chains[static_cast<size_t>(job.desc.harq_proc)];
  if (chain.blocks > 0 && chain.ndi != job.desc.ndi) {
    running.used -= chain.pages;
    chain = Chain();
  }
  chain.ndi = job.desc.ndi;
  const int pages = gdr::geometry_of(job.desc).pages();
  const std::set<int> quotas = running.quota.values(job.doorbell, seen);
  if (job.desc.cb_index < chain.blocks) {
    counts_.combined++;
    if (running.used > *quotas.begin()) {
      counts_.combined_over_quota++;
    }
  } else if (job.desc.cb_index == chain.blocks) {
    const int low = running.used;
    const int high = running.used + freed_in_batch;
    bool may_grant = false;
    bool may_refuse = false;
    for (int quota : quotas) {
      may_grant = may_grant || low + pages <= quota;
      may_refuse = may_refuse || high + pages > quota;
    }
    const bool exact = quotas.size() == 1 && low == high;
    require(cpl.harq_stored ? may_grant : may_refuse,
            "queue " + std::to_string(running.queue) + " tag " + hex(job.desc.tag) + " process " +
                std::to_string(job.desc.harq_proc) + " asks for " + std::to_string(pages) +
                " pages with " + std::to_string(low) + " to " + std::to_string(high) +
                " pages in use and Q_HARQ_QUOTA values " + text(quotas) + " from cycle " +
                std::to_string(job.doorbell) + " to " + std::to_string(seen) + ", HARQ-stored flag " +
                std::to_string(cpl.harq_stored));
    if (cpl.harq_stored) {
      (exact ? counts_.quota_exact_grant : counts_.quota_set_grant)++;
      chain.blocks = 1;
      chain.pages = pages;
      running.used += pages;
    } else {
      (exact ? counts_.quota_exact_refusal : counts_.quota_set_refusal)++;
    }
  }
  if (cpl.tb_last && cpl.tb_crc_ok && chain.blocks > 0) {
    running.used -= chain.pages;
    freed_in_batch += chain.pages;
    chain = Chain();
  }
}

void ConfigWrites::retire(Running& running) {
  int freed_in_batch = 0;
  for (size_t i = 0; i < running.batch.size(); i++) {
    Job& job = env_.job(running.batch[i]);
    const gdr::Completion cpl = read_completion(running.queue, running.completed + i);
    require(cpl.tag == job.desc.tag && cpl.ring_index == (job.ring_index & 0xffff),
            "queue " + std::to_string(running.queue) + " completion " +
                std::to_string(running.completed + i) + " has tag " + hex(cpl.tag) + " and ring index " +
                std::to_string(cpl.ring_index) + ", expected tag " + hex(job.desc.tag) +
                " and ring index " + std::to_string(job.ring_index & 0xffff));
    apply_cap(running, job, cpl, running.seen[i]);
    if (running.harq) {
      account_harq(running, job, cpl, running.seen[i], freed_in_batch);
    }
  }
  env_.poll(running.queue);
  for (int id : running.batch) {
    require(env_.job(id).done, "queue " + std::to_string(running.queue) + " job " + std::to_string(id) +
                                   " was not taken by the scoreboard");
  }
  running.completed += running.batch.size();
  running.batch.clear();
  running.seen.clear();
  running.next_post = env_.sim().cycle() + static_cast<uint64_t>(rng_.uniform(0, 1500));
  if (running.harq && !open_harq_batch()) {
    check_pages();
  }
}

bool ConfigWrites::open_harq_batch() const {
  for (int q = 0; q < kHarqQueues; q++) {
    if (!running_[static_cast<size_t>(q)].batch.empty()) {
      return true;
    }
  }
  return false;
}

// with no HARQ job in flight the pages in use are known exactly
void ConfigWrites::check_pages() {
  env_.sim().step(64);
  int used = 0;
  for (int q = 0; q < kHarqQueues; q++) {
    const Running& running = running_[static_cast<size_t>(q)];
    used += running.used;
    require(running.used == env_.harq().pages_used(q),
            "queue " + std::to_string(q) + " holds " + std::to_string(running.used) +
                " pages by its completions, the model holds " + std::to_string(env_.harq().pages_used(q)));
  }
  const int free_pages = static_cast<int>(env_.read_reg(GDR_REG_FREE_PAGES) & 0x3fffu);
  require(free_pages == env_.total_pages() - used,
          "FREE_PAGES reads " + std::to_string(free_pages) + " with " + std::to_string(used) + " of " +
              std::to_string(env_.total_pages()) + " pages held and no HARQ job in flight");
  counts_.page_checks++;
}

void ConfigWrites::read_back(uint32_t addr, uint32_t mask, uint32_t want) {
  if (!rng_.chance(0.2)) {
    return;
  }
  const uint32_t value = env_.read_reg(addr) & mask;
  require(value == want, "register " + hex(addr) + " reads " + hex(value) + " after a write of " + hex(want));
}

void ConfigWrites::set_slot_limit(Running& running, int value) {
  const uint32_t addr = GDR_REG_Q_SLOT_LIMIT(static_cast<uint32_t>(running.queue));
  env_.write_reg(addr, static_cast<uint32_t>(value));
  running.slot_limit.write(env_.sim().cycle(), value);
  running.zero_settled = false;
  const uint64_t hold = static_cast<uint64_t>(rng_.uniform(300, 8000));
  running.restore_slots_at = value == 0 ? env_.sim().cycle() + hold : 0;
  read_back(addr, 0x3fu, static_cast<uint32_t>(value));
}

void ConfigWrites::set_quota(Running& running, int value) {
  const uint32_t addr = GDR_REG_Q_HARQ_QUOTA(static_cast<uint32_t>(running.queue));
  env_.write_reg(addr, static_cast<uint32_t>(value));
  running.quota.write(env_.sim().cycle(), value);
  read_back(addr, 0x3fffu, static_cast<uint32_t>(value));
}

void ConfigWrites::set_iter_cap(Running& running, int value) {
  const uint32_t addr = GDR_REG_Q_ITER_CAP(static_cast<uint32_t>(running.queue));
  env_.write_reg(addr, static_cast<uint32_t>(value));
  running.iter_cap.write(env_.sim().cycle(), value);
  const uint64_t hold = static_cast<uint64_t>(rng_.uniform(200, 3000));
  running.restore_cap_at = value == 0 ? env_.sim().cycle() + hold : 0;
  read_back(addr, 0x1fu, static_cast<uint32_t>(value));
}

void ConfigWrites::toggle_idle() {
  const int q = rng_.uniform(kRunningQueues, kQueues - 1);
  const bool enable = !idle_enabled_[static_cast<size_t>(q)];
  env_.set_enable(q, enable);
  idle_enabled_[static_cast<size_t>(q)] = enable;
  read_back(GDR_REG_Q_CTRL(static_cast<uint32_t>(q)), 0x7u, enable ? GDR_Q_CTRL_ENABLE : 0u);
}

void ConfigWrites::write_one() {
  Running& running = running_[static_cast<size_t>(rng_.uniform(0, kRunningQueues - 1))];
  Running& harq = running_[static_cast<size_t>(rng_.uniform(0, kHarqQueues - 1))];
  const int kind = rng_.uniform(0, 9);
  counts_.writes++;
  if (kind < 3) {
    const int pick = rng_.uniform(0, 9);
    const int small = rng_.uniform(1, 3);
    const int large = rng_.uniform(4, kLargestSlotLimit);
    set_slot_limit(running, pick < 3 ? 0 : pick < 7 ? small : large);
  } else if (kind < 6) {
    // cuts below the pages in use, small values and raises
    const int pick = rng_.uniform(0, 9);
    int value = rng_.uniform(0, std::max(harq.used - 1, 0));
    if (pick >= 4 && pick < 7) {
      value = rng_.uniform(0, 6);
    } else if (pick >= 7) {
      value = pick == 9 ? kQuotaRestored : rng_.uniform(harq.used + 1, harq.used + 12);
    }
    set_quota(harq, value);
  } else if (kind < 8) {
    const int pick = rng_.uniform(0, 19);
    set_iter_cap(running, pick == 0 ? 0 : pick < 14 ? rng_.uniform(1, 5) : 31);
  } else {
    toggle_idle();
  }
}

// writes back to back on the register bus, or a single one
void ConfigWrites::write_burst() {
  const int count = rng_.chance(0.3) ? rng_.uniform(2, 4) : 1;
  for (int i = 0; i < count; i++) {
    write_one();
  }
  counts_.back_to_back += count > 1 ? 1 : 0;
}

void ConfigWrites::restore_due() {
  const uint64_t now = env_.sim().cycle();
  for (Running& running : running_) {
    if (running.restore_slots_at != 0 && now >= running.restore_slots_at) {
      set_slot_limit(running, rng_.uniform(1, kLargestSlotLimit));
    }
    if (running.restore_cap_at != 0 && now >= running.restore_cap_at) {
      set_iter_cap(running, rng_.uniform(1, 31));
    }
  }
}

void ConfigWrites::run() {
  setup();
  const uint64_t traffic_end = env_.sim().cycle() + 300000;
  uint64_t next_write = env_.sim().cycle() + 200;
  const uint64_t drain_limit = traffic_end + 4000000;

  // The scoreboard is left to poll only in retire(), because the cap check
  // must see each completion before the model takes it. The simulation is
  // therefore stepped without the environment's own service.
  while (true) {
    const uint64_t now = env_.sim().cycle();
    if (writing_ && now >= traffic_end) {
      writing_ = false;
      for (Running& running : running_) {
        set_slot_limit(running, kLargestSlotLimit);
        set_iter_cap(running, 31);
        if (running.harq) {
          set_quota(running, kQuotaRestored);
        }
      }
    }
    if (writing_) {
      restore_due();
      if (now >= next_write) {
        write_burst();
        const int gap = rng_.uniform(0, 5) == 0 ? 0 : rng_.uniform(1, 600);
        next_write = env_.sim().cycle() + static_cast<uint64_t>(gap);
      }
    }
    bool open = false;
    for (Running& running : running_) {
      if (running.batch.empty() && writing_ && env_.sim().cycle() >= running.next_post) {
        post(running);
      }
      watch(running);
      open = open || !running.batch.empty();
    }
    if (!writing_ && !open) {
      break;
    }
    require(env_.sim().cycle() < drain_limit, "the queues did not drain after the limits were restored");
    env_.sim().step(static_cast<uint64_t>(rng_.uniform(1, 24)));
  }

  bench_.finish();
  for (const Running& running : running_) {
    const uint64_t taken = env_.totals(running.queue).completed;
    require(taken == running.completed, "queue " + std::to_string(running.queue) + " has " +
                                            std::to_string(taken) + " completions in the scoreboard, " +
                                            std::to_string(running.completed) + " were read");
  }
  for (int q = kRunningQueues; q < kQueues; q++) {
    require(env_.totals(q).completed == 0, "idle queue " + std::to_string(q) + " completed a job");
  }
  check_pages();

  std::printf("config_writes: %d register writes, %d back to back\n", counts_.writes, counts_.back_to_back);
  std::printf("config_writes: iteration caps %d exact, %d from a set, %d ERR_ITER\n", counts_.cap_exact,
              counts_.cap_set, counts_.err_iter);
  std::printf("config_writes: HARQ appends granted %d exact, %d from a set, refused %d exact, %d from a set\n",
              counts_.quota_exact_grant, counts_.quota_set_grant, counts_.quota_exact_refusal,
              counts_.quota_set_refusal);
  std::printf("config_writes: %d blocks combined, %d of them over the quota, %d page checks\n",
              counts_.combined, counts_.combined_over_quota, counts_.page_checks);
  std::printf("config_writes: %d zero slot-limit windows, at most %d completions after one settled\n",
              counts_.zero_windows, counts_.zero_most);
  require(counts_.quota_exact_grant + counts_.quota_set_grant > 0 &&
              counts_.quota_exact_refusal + counts_.quota_set_refusal > 0,
          "the quota writes never both granted and refused an append");
  require(counts_.combined > 0, "no retransmission combined stored soft bits");
  require(counts_.cap_set > 0, "no job completed with a Q_ITER_CAP write in its window");
  require(counts_.zero_windows > 0, "no zero slot limit lasted past the completion path");
}

void test_config_writes(TestBench& bench) {
  ConfigWrites test(bench);
  test.run();
}

}  // namespace

std::vector<TestCase> config_write_tests() {
  return {
      {"config_writes",
       "Q_SLOT_LIMIT, Q_HARQ_QUOTA, Q_ITER_CAP and idle-queue enables rewritten at random during HARQ and "
       "short-decode traffic",
       true, true, test_config_writes},
  };
}

}  // namespace gdr_tb
