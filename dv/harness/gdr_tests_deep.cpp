#include <algorithm>
#include <cstdio>
#include <deque>
#include <string>
#include <utility>
#include <vector>

#include "gdr_tests.h"

namespace gdr_tb {

namespace {

constexpr int kPoolPages = 512;
constexpr int kProcesses = 16;
constexpr int kTransmissions = 400;
constexpr int kMaxDepth = 32;
// a queue that completes nothing for this long with jobs in flight is stuck
constexpr uint64_t kStallCycles = 400000;

void require(TestBench& bench, bool condition, const std::string& what) {
  if (!condition) {
    bench.env.sim().fail(what);
  }
}

struct Process {
  const TransportBlock* tb = nullptr;
  JobFields fields;
  std::vector<int> ids;
  int transmissions = 0;
  bool ndi = false;
  // pages the design may hold for the process while its jobs are in flight
  int bound = 0;
};

// the next transmission of a queue, drawn once and posted when it fits
struct Planned {
  bool valid = false;
  int process = -1;
  bool retransmission = false;
  JobFields fields;
  std::vector<Job> jobs;
  int pool_pages = 0;
};

struct DeepQueue {
  int queue = 0;
  int depth = 0;
  int pool_share = 0;
  int harq_quota = 0;
  std::vector<Process> processes;
  std::deque<int> ids;
  // each job of a retransmission with the job of the transmission before it
  std::vector<std::pair<int, int>> retransmitted;
  Planned next;
  int peak = 0;
  int tbs = 0;
  int retransmissions = 0;
  int crc16 = 0;
  int multi = 0;
};

bool idle(Env& env, const Process& process) {
  for (int id : process.ids) {
    if (!env.job(id).done) {
      return false;
    }
  }
  return true;
}

int in_flight(Env& env, DeepQueue& dq) {
  while (!dq.ids.empty() && env.job(dq.ids.front()).done) {
    dq.ids.pop_front();
  }
  return static_cast<int>(dq.ids.size());
}

int pool_pages_in_flight(Env& env, DeepQueue& dq) {
  int pages = 0;
  for (int id : dq.ids) {
    if (!env.job(id).done) {
      pages += (env.job(id).desc.e + gdr::kPoolPageLlrs - 1) / gdr::kPoolPageLlrs;
    }
  }
  return pages;
}

int harq_pages(const TransportBlock& tb) {
  return tb.cb_count() * ((tb.n() + gdr::kHarqPageLlrs - 1) / gdr::kHarqPageLlrs);
}

const TransportBlock& draw_tb(TestBench& bench) {
  Rng& rng = bench.rng;
  const int bg = rng.uniform(1, 2);
  const double kind = rng.real();
  if (kind < 0.2) {
    const int cbs = rng.uniform(2, 3);
    const int zc = cbs == 2 ? rng.pick(std::vector<int>{256, 384}) : 384;
    return bench.tb_for_zc(bg, zc, cbs);
  }
  if (kind < 0.35) {
    return bench.new_tb(bg, 8 * rng.uniform(3, 478));
  }
  return bench.tb_for_zc(bg, rng.pick(std::vector<int>{32, 64, 128, 384}), 1);
}

// A process carries one transmission at a time, because whether the end of a
// passing block frees its chain before the next transmission of the process
// is reserved depends on timing. A new block keeps HARQ only while the pages
// that every process may hold stay within the quota, so the design never has
// cause to refuse pages.
void plan(TestBench& bench, DeepQueue& dq) {
  Env& env = bench.env;
  Rng& rng = bench.rng;
  Planned& next = dq.next;
  next = Planned();

  std::vector<int> free_processes;
  std::vector<int> failed;
  int held = 0;
  for (int p = 0; p < kProcesses; p++) {
    Process& process = dq.processes[static_cast<size_t>(p)];
    if (!idle(env, process)) {
      held += process.bound;
      continue;
    }
    // an idle process holds what the model holds
    process.bound = env.harq().process(dq.queue, p).pages();
    held += process.bound;
    free_processes.push_back(p);
    if (process.tb == nullptr || process.ids.empty() || process.transmissions >= 4) {
      continue;
    }
    const Job& last = env.job(process.ids.back());
    if (last.cpl.status == gdr::kStOk && !last.cpl.tb_crc_ok) {
      failed.push_back(p);
    }
  }

  const TransportBlock* tb = nullptr;
  JobFields fields;
  if (!failed.empty() && rng.chance(0.7)) {
    next.process = rng.pick(failed);
    next.retransmission = true;
    const Process& process = dq.processes[static_cast<size_t>(next.process)];
    tb = process.tb;
    fields = process.fields;
  } else {
    tb = &draw_tb(bench);
    fields.harq_en = rng.chance(0.7) && !free_processes.empty();
    fields.et_en = rng.chance(0.8);
    fields.iter_limit = rng.uniform(1, 12);
    fields.harq_proc = rng.uniform(0, kProcesses - 1);
    if (fields.harq_en) {
      next.process = rng.pick(free_processes);
      const Process& process = dq.processes[static_cast<size_t>(next.process)];
      const int bound = std::max(process.bound, harq_pages(*tb));
      if (held - process.bound + bound > dq.harq_quota) {
        fields.harq_en = false;
        next.process = -1;
      } else {
        fields.harq_proc = next.process;
        fields.ndi = !process.ndi;
      }
    }
  }

  const int transmissions = next.process >= 0 ? dq.processes[static_cast<size_t>(next.process)].transmissions : 0;
  const int rvs[] = {0, 2, 3, 1};
  Transmission tx;
  tx.rv = next.retransmission ? rvs[transmissions % 4] : 0;
  tx.qm = rng.pick(std::vector<int>{1, 2, 4, 6, 8});
  tx.e = e_for_rate(*tb, 0.3 + 0.6 * rng.real(), tx.qm);
  tx.snr_db = rng.chance(0.3) ? 100.0 : 2.0 * tx.qm + rng.uniform(-2, 6);
  // weak transmissions of HARQ blocks, so that retransmissions combine
  if (fields.harq_en && rng.chance(0.4)) {
    tx.snr_db = 2.0 * tx.qm + rng.uniform(-6, -1);
  }
  for (int cb = 0; cb < tb->cb_count(); cb++) {
    Job job = bench.make_job(dq.queue, *tb, cb, tx, fields);
    if (rng.chance(0.08)) {
      job.desc.iter_limit = 0;
    }
    next.pool_pages += (job.desc.e + gdr::kPoolPageLlrs - 1) / gdr::kPoolPageLlrs;
    next.jobs.push_back(job);
  }
  next.fields = fields;
  next.valid = true;
}

bool fits(Env& env, DeepQueue& dq) {
  if (in_flight(env, dq) >= dq.depth) {
    return false;
  }
  // the inline stream is not flow controlled, so the LLRs of the jobs in
  // flight are kept within the queue's pool share
  return env.look_aside() || pool_pages_in_flight(env, dq) + dq.next.pool_pages <= dq.pool_share;
}

void post(Env& env, DeepQueue& dq) {
  Planned& next = dq.next;
  std::vector<int> ids;
  for (const Job& job : next.jobs) {
    ids.push_back(env.submit(job, false));
    dq.ids.push_back(ids.back());
  }
  if (next.process >= 0) {
    Process& process = dq.processes[static_cast<size_t>(next.process)];
    if (next.retransmission) {
      for (size_t cb = 0; cb < ids.size() && cb < process.ids.size(); cb++) {
        dq.retransmitted.emplace_back(ids[cb], process.ids[cb]);
      }
    } else {
      process.tb = next.jobs.front().tb;
      process.fields = next.fields;
      process.ndi = next.fields.ndi;
      process.transmissions = 0;
      process.bound = std::max(process.bound, harq_pages(*process.tb));
    }
    process.ids = ids;
    process.transmissions++;
  }
  const TransportBlock& tb = *next.jobs.front().tb;
  dq.tbs++;
  dq.retransmissions += next.retransmission;
  dq.crc16 += gdr::tb_crc_type(tb.a) == gdr::CrcType::kCrc16;
  dq.multi += tb.cb_count() > 1;
  dq.peak = std::max(dq.peak, in_flight(env, dq));
  next.valid = false;
}

// Several transport blocks in flight on every queue, each queue posting up to
// its own depth and changing it now and then, so the rings fill and drain
void test_random_deep(TestBench& bench) {
  Env& env = bench.env;
  Rng& rng = bench.rng;
  env.start();

  std::vector<int> numbers;
  for (int q = 0; q < kQueues; q++) {
    numbers.push_back(q);
  }
  for (int i = kQueues - 1; i > 0; i--) {
    std::swap(numbers[static_cast<size_t>(i)], numbers[static_cast<size_t>(rng.uniform(0, i))]);
  }
  const int active = rng.uniform(4, 6);
  numbers.resize(static_cast<size_t>(active));
  std::sort(numbers.begin(), numbers.end());

  // pool shares and HARQ quotas split evenly, so neither runs out
  std::vector<DeepQueue> queues(static_cast<size_t>(active));
  for (int q = 0; q < kQueues; q++) {
    if (std::find(numbers.begin(), numbers.end(), q) == numbers.end()) {
      QueueSetup off;
      off.enable = false;
      off.pool_share = 0;
      off.harq_quota = 0;
      env.setup_queue(q, off);
    }
  }
  for (int i = 0; i < active; i++) {
    DeepQueue& dq = queues[static_cast<size_t>(i)];
    dq.queue = numbers[static_cast<size_t>(i)];
    dq.depth = rng.uniform(4, kMaxDepth);
    dq.pool_share = kPoolPages / active;
    dq.harq_quota = env.total_pages() / active;
    dq.processes.resize(kProcesses);
    QueueSetup setup;
    setup.weight = rng.uniform(1, 8);
    setup.iter_cap = rng.chance(0.2) ? rng.uniform(2, 10) : 31;
    setup.slot_limit = rng.uniform(2, 8);
    setup.pool_share = dq.pool_share;
    setup.harq_quota = dq.harq_quota;
    setup.desc_log2 = rng.uniform(5, 7);
    setup.cpl_log2 = rng.uniform(5, 7);
    setup.irq_count = rng.uniform(1, 4);
    setup.irq_timer = rng.chance(0.5) ? rng.uniform(100, 2000) : 0;
    env.setup_queue(dq.queue, setup);
    std::printf("queue %2d: weight %d, slot limit %d, iteration cap %d, depth %d\n", dq.queue, setup.weight,
                setup.slot_limit, setup.iter_cap, dq.depth);
  }

  // run watchdog on top of the waits' own time-outs
  const uint64_t limit = env.sim().cycle() + 60000ull * kTransmissions;
  if (env.sim().watchdog() == 0 || env.sim().watchdog() > limit) {
    env.sim().set_watchdog(limit);
  }

  int sent = 0;
  int most_backlogged = 0;
  uint64_t seen = env.completions();
  uint64_t progress = env.sim().cycle();
  while (sent < kTransmissions) {
    const int first = rng.uniform(0, active - 1);
    for (int i = 0; i < active && sent < kTransmissions; i++) {
      DeepQueue& dq = queues[static_cast<size_t>((first + i) % active)];
      // a burst of transmissions behind one doorbell
      const int burst = rng.uniform(1, 4);
      int posted = 0;
      while (posted < burst && sent < kTransmissions) {
        if (!dq.next.valid) {
          plan(bench, dq);
        }
        if (!fits(env, dq)) {
          break;
        }
        post(env, dq);
        posted++;
        sent++;
      }
      if (posted > 0) {
        env.doorbell(dq.queue);
      }
      if (rng.chance(0.03)) {
        dq.depth = rng.uniform(1, kMaxDepth);
      }
    }

    int backlogged = 0;
    for (DeepQueue& dq : queues) {
      backlogged += in_flight(env, dq) >= 4;
    }
    most_backlogged = std::max(most_backlogged, backlogged);

    env.step(static_cast<uint64_t>(rng.uniform(1, 64)));
    if (env.completions() != seen) {
      seen = env.completions();
      progress = env.sim().cycle();
    } else if (env.sim().cycle() > progress + kStallCycles) {
      env.sim().fail("no completion for " + std::to_string(kStallCycles) + " cycles with jobs in flight");
    }
  }
  bench.finish(2000000);

  int deepest = 0;
  int crc16 = 0;
  int multi = 0;
  int combined = 0;
  for (const DeepQueue& dq : queues) {
    // the model combines when both transmissions of a block stored soft bits
    for (const auto& pair : dq.retransmitted) {
      const gdr::Completion& now = env.job(pair.first).cpl;
      const gdr::Completion& before = env.job(pair.second).cpl;
      combined += now.status == gdr::kStOk && now.harq_stored && before.status == gdr::kStOk && before.harq_stored;
    }
    std::printf("queue %2d: %d transmissions, %d retransmissions, at most %d jobs in flight\n", dq.queue, dq.tbs,
                dq.retransmissions, dq.peak);
    deepest = std::max(deepest, dq.peak);
    crc16 += dq.crc16;
    multi += dq.multi;
  }
  std::printf("%d CRC16 and %d multi-block transport blocks, %d code blocks combined, at most %d queues with 4 or "
              "more jobs in flight\n",
              crc16, multi, combined, most_backlogged);
  require(bench, most_backlogged >= 3, "fewer than three queues were backlogged at once");
  require(bench, deepest >= 16, "no queue held 16 or more jobs in flight");
  require(bench, combined > 0 && crc16 > 0 && multi > 0,
          "the run combined no code block, or posted no CRC16 or no multi-block transport block");
}

}  // namespace

std::vector<TestCase> deep_tests() {
  return {
      {"random_deep", "pseudo-random jobs with several transport blocks in flight on every queue", true, true,
       test_random_deep},
  };
}

}  // namespace gdr_tb
