#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "gdr_latency.h"
#include "gdr_regs.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

Transmission tx_rate(const TransportBlock& tb, double rate, int qm, double snr_db) {
  Transmission tx;
  tx.qm = qm;
  tx.e = e_for_rate(tb, rate, qm);
  tx.snr_db = snr_db;
  return tx;
}

void require(TestBench& bench, bool condition, const std::string& what) {
  if (!condition) {
    bench.env.sim().fail(what);
  }
}

// engine-cycle estimate that the scheduler charges at dispatch
int engine_estimate(const Job& job) {
  const gdr::CbGeometry geom = gdr::geometry_of(job.desc);
  const gdr::Recovered fresh = gdr::rate_recover(geom, job.desc.rv, job.desc.qm, job.llrs);
  return job.desc.iter_limit * Env::iteration_budget(job.desc.bg, gdr::active_layers(geom, fresh.highest));
}

int pool_pages(const Job& job) { return (job.desc.e + gdr::kPoolPageLlrs - 1) / gdr::kPoolPageLlrs; }

uint64_t clipped(uint64_t first, uint64_t last, uint64_t window_first, uint64_t window_last) {
  const uint64_t from = std::max(first, window_first);
  const uint64_t to = std::min(last, window_last);
  return to > from ? to - from : 0;
}

// a queue kept at depth jobs posted and not yet complete
struct WeightedFeed {
  int queue = 0;
  int weight = 1;
  int iterations = 1;
  int depth = 8;
  int estimate = 0;
  std::vector<int> ids;
  size_t oldest = 0;
};

// four backlogged queues of weights 4, 1, 2, 1 whose jobs differ in decode
// length, so neither a round robin over jobs nor one weighted by job count
// gives each queue its weighted share of the engine cycles.
void test_weights(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  const uint32_t quantum = env.read_reg(GDR_REG_QUANTUM);
  const TransportBlock& tb = bench.tb_for_zc(1, 96, 1);
  const Transmission tx = tx_rate(tb, 0.89, 2, 6.0);
  JobFields fields;
  fields.et_en = false;
  fields.harq_en = false;

  std::vector<WeightedFeed> feeds(4);
  const int weights[] = {4, 1, 2, 1};
  const int iterations[] = {3, 6, 4, 5};
  for (int q = 0; q < 4; q++) {
    WeightedFeed& feed = feeds[static_cast<size_t>(q)];
    feed.queue = q;
    feed.weight = weights[q];
    feed.iterations = iterations[q];
    fields.iter_limit = feed.iterations;
    const Job probe = bench.make_job(q, tb, 0, tx, fields);
    feed.estimate = engine_estimate(probe);
    QueueSetup setup;
    setup.weight = feed.weight;
    setup.slot_limit = 8;
    setup.pool_share = std::max(32, feed.depth * pool_pages(probe));
    env.setup_queue(q, setup);
  }

  // backlog
  LatencyLog& log = LatencyLog::instance();
  log.attach(&env.sim());
  log.clear();
  const uint64_t span = 400000;
  const uint64_t begin = env.sim().cycle();
  while (env.sim().cycle() < begin + span) {
    for (WeightedFeed& feed : feeds) {
      while (feed.oldest < feed.ids.size() && env.job(feed.ids[feed.oldest]).done) {
        feed.oldest++;
      }
      fields.iter_limit = feed.iterations;
      while (static_cast<int>(feed.ids.size() - feed.oldest) < feed.depth) {
        feed.ids.push_back(env.submit(bench.make_job(feed.queue, tb, 0, tx, fields)));
      }
    }
    env.step(8);
  }
  const uint64_t window_first = begin + span / 8;
  const uint64_t window_last = env.sim().cycle();
  bench.finish(40000000);

  // engine cycles inside the window
  std::vector<double> used(feeds.size(), 0.0);
  double total = 0.0;
  int unmatched = 0;
  for (size_t index = 0; index < feeds.size(); index++) {
    for (int id : feeds[index].ids) {
      const Job& job = env.job(id);
      LatencyMarks marks;
      if (!log.take(job.queue, job.ring_index, marks)) {
        unmatched++;
        continue;
      }
      const double cycles = static_cast<double>(clipped(marks.start, marks.done, window_first, window_last));
      used[index] += cycles;
      total += cycles;
    }
  }
  require(bench, unmatched == 0,
          std::to_string(unmatched) + " jobs have no complete start and done events from the scheduler");

  // a queue's engine cycles in the window equal the credit of the rounds
  // added in it, give or take e = 9 X + w Q: the jobs in its banks at either
  // end (two decoding, two spare, each up to its estimate X) and the change
  // of its deficit, which stays within one estimate below zero and one credit
  // w Q above. With every other queue off by its own e the other way, the
  // share of queue i is at least owed - (owed (E - e) + (1 - owed) e) / T for
  // T engine cycles in the window and E the sum of e. The 95% rule of the
  // other share tests applies where that floor is higher.
  int weight_total = 0;
  double slack_total = 0.0;
  std::vector<double> slack(feeds.size(), 0.0);
  for (size_t index = 0; index < feeds.size(); index++) {
    weight_total += feeds[index].weight;
    slack[index] = 9.0 * feeds[index].estimate + static_cast<double>(feeds[index].weight) * quantum;
    slack_total += slack[index];
  }
  const double span_cycles = static_cast<double>(window_last - window_first);
  std::printf("window %llu to %llu, engines busy %.3f, quantum %u\n",
              static_cast<unsigned long long>(window_first), static_cast<unsigned long long>(window_last),
              total / (2.0 * span_cycles), quantum);
  std::printf("queue weight iterations estimate jobs engine_cycles share weighted_share edge_floor floor fraction\n");
  std::string missed;
  for (size_t index = 0; index < feeds.size(); index++) {
    const WeightedFeed& feed = feeds[index];
    const double owed = static_cast<double>(feed.weight) / weight_total;
    const double share = total > 0.0 ? used[index] / total : 0.0;
    const double edge_floor =
        total > 0.0 ? owed - (owed * (slack_total - slack[index]) + (1.0 - owed) * slack[index]) / total : 1.0;
    const double floor = std::min(0.95 * owed, edge_floor);
    std::printf("%5d %6d %10d %8d %4zu %13.0f %5.3f %14.3f %10.3f %5.3f %8.3f\n", feed.queue, feed.weight,
                feed.iterations, feed.estimate, feed.ids.size(), used[index], share, owed, edge_floor, floor,
                share / owed);
    if (share < floor) {
      missed += " " + std::to_string(feed.queue);
    }
  }
  require(bench, missed.empty(), "queues" + missed + " got less than their weighted share of the engine cycles");
}

// dispatches of every queue, counted live from the core probes; every
// dispatch takes a HARQ response, also with HARQ off
class DispatchCount : public Agent {
 public:
  explicit DispatchCount(Sim& sim) : sim_(sim) { sim.add(this); }

  void sample() override {
    const CoreProbes& probes = sim_.dut().probes;
    if (!sim_.in_reset() && probes.harq_rsp) {
      reserved[probes.harq_jid >> 5]++;
    }
  }

  int reserved[16] = {};

 private:
  Sim& sim_;
};

struct StuckRun {
  int slot_limit = 0;
  int held = 0;  // slots queue 0 may hold under its limit and the slots kept for idle queues
};

// queue 0 posts a block that runs to the iteration cap and, behind it, short
// blocks that finish on the other engine and wait in their output slots for
// the head. Once queue 0 holds every slot it may, queues 1 to 7 post short
// blocks of their own.
void run_stuck(TestBench& bench, DispatchCount& dispatches, const StuckRun& run) {
  Env& env = bench.env;
  Sim& sim = env.sim();
  QueueSetup head_queue = env.queue_setup(0);
  head_queue.slot_limit = run.slot_limit;
  env.setup_queue(0, head_queue);
  LatencyLog& log = LatencyLog::instance();
  log.clear();
  const int base_reserved = dispatches.reserved[0];
  const int short_count = run.held + 4;

  // queue 0: the head and the short blocks behind it
  JobFields capped;
  capped.iter_limit = 31;
  capped.harq_en = false;
  JobFields quick;
  quick.harq_en = false;
  const TransportBlock& large = bench.tb_for_zc(1, 384, 1);
  const int head = env.submit(bench.make_job(0, large, 0, tx_rate(large, 0.34, 2, -8.0), capped), false);
  std::vector<int> behind;
  for (int i = 0; i < short_count; i++) {
    const TransportBlock& tb = bench.new_tb(2, 200);
    behind.push_back(env.submit(bench.make_job(0, tb, 0, tx_rate(tb, 0.5, 2, 100.0), quick), false));
  }
  env.doorbell(0);

  // the head and held - 1 short blocks have their slots
  sim.wait_until([&] { return dispatches.reserved[0] - base_reserved >= run.held; }, 400000,
                 "queue 0 taking " + std::to_string(run.held) + " output slots");
  const uint64_t full_at = sim.cycle();

  // queues 1 to 7, two short blocks each
  std::vector<std::vector<int>> others(8);
  for (int q = 1; q < 8; q++) {
    for (int i = 0; i < 2; i++) {
      const TransportBlock& tb = bench.new_tb(2, 200 + 8 * q);
      others[static_cast<size_t>(q)].push_back(
          env.submit(bench.make_job(q, tb, 0, tx_rate(tb, 0.5, 2, 100.0), quick), false));
    }
    env.doorbell(q);
  }
  bench.finish();

  // the head ran to the cap on engine 0
  const Job& head_job = env.job(head);
  LatencyMarks head_marks;
  require(bench, log.take(0, head_job.ring_index, head_marks) && head_marks.engine == 0,
          "queue 0's head did not decode on engine 0");
  require(bench, head_job.cpl.iterations == 31 && !head_job.cpl.converged,
          "queue 0's head stopped after " + std::to_string(head_job.cpl.iterations) + " iterations");
  const uint64_t head_done = head_marks.done;

  // queue 0 held exactly its slots: held - 1 short blocks dispatched before
  // the head finished, and the next one eligible but kept back until then
  int before = 0;
  int finished = 0;
  uint64_t next_eligible = 0;
  uint64_t next_dispatch = 0;
  for (int id : behind) {
    const Job& job = env.job(id);
    LatencyMarks marks;
    require(bench, log.take(0, job.ring_index, marks), "a short block of queue 0 has no scheduler events");
    if (marks.dispatch < head_done) {
      before++;
      const bool beside = marks.engine == 1 && marks.done < head_done;
      finished += beside;
      if (!beside) {
        std::printf("queue 0 block %d: dispatched %llu, loaded %llu, started %llu on engine %d, done %llu\n",
                    job.ring_index, static_cast<unsigned long long>(marks.dispatch),
                    static_cast<unsigned long long>(marks.loaded), static_cast<unsigned long long>(marks.start),
                    marks.engine, static_cast<unsigned long long>(marks.done));
      }
    } else if (next_dispatch == 0) {
      next_eligible = marks.eligible;
      next_dispatch = marks.dispatch;
    }
  }
  std::printf("slot limit %d: queue 0 held %d slots (head and %d short blocks, %d of them decoded on engine 1 "
              "beside the head) from cycle %llu; head dispatched at %llu, loaded at %llu, started at %llu, "
              "done at %llu; next short block eligible at %llu, dispatched at %llu\n",
              run.slot_limit, before + 1, before, finished, static_cast<unsigned long long>(full_at),
              static_cast<unsigned long long>(head_marks.dispatch), static_cast<unsigned long long>(head_marks.loaded),
              static_cast<unsigned long long>(head_marks.start), static_cast<unsigned long long>(head_done), static_cast<unsigned long long>(next_eligible),
              static_cast<unsigned long long>(next_dispatch));
  require(bench, before + 1 == run.held,
          "queue 0 held " + std::to_string(before + 1) + " output slots while its head decoded, expected " +
              std::to_string(run.held));
  require(bench, next_eligible != 0 && next_eligible < head_done && next_dispatch > head_done,
          "queue 0's next short block was not kept waiting for a slot while its head decoded");
  require(bench, full_at < head_done, "queue 0 filled its output slots only after its head was done");

  // queues 1 to 7 ran on engine 1 beside the stuck head
  for (int q = 1; q < 8; q++) {
    const std::vector<int>& ids = others[static_cast<size_t>(q)];
    int beside = 0;
    for (int id : ids) {
      const Job& job = env.job(id);
      LatencyMarks marks;
      require(bench, log.take(q, job.ring_index, marks),
              "a block of queue " + std::to_string(q) + " has no scheduler events");
      beside += job.completed < head_done;
      std::printf("queue %d block %d: dispatched %llu on engine %d, done %llu, completion seen %llu\n", q,
                  job.ring_index, static_cast<unsigned long long>(marks.dispatch), marks.engine,
                  static_cast<unsigned long long>(marks.done), static_cast<unsigned long long>(job.completed));
    }
    require(bench, beside == static_cast<int>(ids.size()),
            "queue " + std::to_string(q) + " completed " + std::to_string(beside) + " of " +
                std::to_string(ids.size()) + " blocks while queue 0's head decoded");
  }
}

// queue 0's head at the iteration cap holds its output slots in turn with
// the short blocks behind it, first up to its slot limit and then up to the
// slots kept for the other enabled queues
void test_head_stuck(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  LatencyLog::instance().attach(&env.sim());
  DispatchCount dispatches(env.sim());
  for (int q = 0; q < kQueues; q++) {
    QueueSetup setup;
    setup.pool_share = q == 0 ? 64 : (q < 8 ? 32 : 16);
    env.setup_queue(q, setup);
  }
  const int slots = 32;
  const int idle_queues = kQueues - 1;
  StuckRun limited;
  limited.slot_limit = 8;
  limited.held = 8;
  run_stuck(bench, dispatches, limited);
  StuckRun reserved;
  reserved.slot_limit = slots;
  reserved.held = slots - idle_queues;
  run_stuck(bench, dispatches, reserved);
}

}  // namespace

std::vector<TestCase> share_tests() {
  return {
      {"weights", "four backlogged queues with weights 4, 1, 2, 1 against their engine-cycle shares", true, true,
       test_weights},
      {"head_stuck", "a queue head at the iteration cap holding its output slots while seven queues complete",
       true, true, test_head_stuck},
  };
}

}  // namespace gdr_tb
