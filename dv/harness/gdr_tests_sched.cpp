#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "gdr_latency.h"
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

// phase-A beats plus one cycle per transmitted column, as the parser counts them
int fe_estimate(const Job& job) {
  const gdr::CbGeometry geom = gdr::geometry_of(job.desc);
  const gdr::Recovered fresh = gdr::rate_recover(geom, job.desc.rv, job.desc.qm, job.llrs);
  return (job.desc.e + kBeatLlrs - 1) / kBeatLlrs + gdr::active_columns(geom, fresh.highest);
}

int pool_pages(const Job& job) { return (job.desc.e + gdr::kPoolPageLlrs - 1) / gdr::kPoolPageLlrs; }

// a queue kept at depth jobs that are posted and not complete
struct Feed {
  int queue = 0;
  int weight = 1;
  int depth = 1;
  std::function<Job()> next;
  std::vector<int> ids;
  size_t oldest = 0;
};

struct Decode {
  int queue = 0;
  int engine = 0;
  uint64_t start = 0;
  uint64_t done = 0;
  int fe = 0;
};

struct Window {
  uint64_t first = 0;
  uint64_t last = 0;
};

// posts every feed for span cycles, drains, and returns the decodes from the
// scheduler's start and done events
std::vector<Decode> run_backlog(TestBench& bench, std::vector<Feed>& feeds, uint64_t span,
                                Window& window) {
  Env& env = bench.env;
  LatencyLog& log = LatencyLog::instance();
  log.attach(&env.sim());
  log.clear();
  const uint64_t begin = env.sim().cycle();
  while (env.sim().cycle() < begin + span) {
    for (Feed& feed : feeds) {
      while (feed.oldest < feed.ids.size() && env.job(feed.ids[feed.oldest]).done) {
        feed.oldest++;
      }
      while (static_cast<int>(feed.ids.size() - feed.oldest) < feed.depth) {
        feed.ids.push_back(env.submit(feed.next()));
      }
    }
    env.step(8);
  }
  window.first = begin + span / 8;
  window.last = env.sim().cycle();
  bench.finish(40000000);

  std::vector<Decode> decodes;
  std::vector<int> queues;
  std::vector<std::vector<std::vector<uint64_t>>> parts(feeds.size());
  std::vector<std::vector<std::vector<uint64_t>>> front(feeds.size());
  int unmatched = 0;
  int unstaged = 0;
  for (size_t index = 0; index < feeds.size(); index++) {
    const Feed& feed = feeds[index];
    queues.push_back(feed.queue);
    parts[index].assign(kLatencyParts, std::vector<uint64_t>());
    front[index].assign(kFrontParts, std::vector<uint64_t>());
    for (int id : feed.ids) {
      const Job& job = env.job(id);
      LatencyMarks marks;
      uint64_t split[kLatencyParts];
      if (!log.take(job.queue, job.ring_index, marks) || marks.engine < 0 ||
          !LatencyLog::split(marks, job.posted, job.completed, split)) {
        unmatched++;
        continue;
      }
      for (int part = 0; part < kLatencyParts; part++) {
        parts[index][static_cast<size_t>(part)].push_back(split[part]);
      }
      const Posting posting{job.posted, job.posted, job.doorbell};
      unstaged += !add_front_split(marks, posting, front[index]);
      Decode decode;
      decode.queue = job.queue;
      decode.engine = marks.engine;
      decode.start = marks.start;
      decode.done = marks.done;
      decode.fe = fe_estimate(job);
      decodes.push_back(decode);
    }
  }
  print_latency_split("posting to completion", queues, parts);
  print_front_split("posting to eligible", queues, front);
  require(bench, unmatched == 0,
          std::to_string(unmatched) + " jobs have no complete start and done events from the scheduler");
  require(bench, unstaged == 0,
          std::to_string(unstaged) + " jobs have no fetch, parse, head or LLR completion event");
  return decodes;
}

// engine cycles of every queue inside the window; returns a figure for each
// queue below 95% of its weighted share of the cycles both engines decoded
std::vector<std::string> short_queues(const std::vector<Feed>& feeds, const std::vector<Decode>& decodes,
                         const Window& window) {
  std::vector<double> used(feeds.size(), 0.0);
  double total = 0.0;
  int weight_total = 0;
  for (const Feed& feed : feeds) {
    weight_total += feed.weight;
  }
  for (const Decode& decode : decodes) {
    const uint64_t first = std::max(decode.start, window.first);
    const uint64_t last = std::min(decode.done, window.last);
    if (last <= first) {
      continue;
    }
    for (size_t index = 0; index < feeds.size(); index++) {
      if (feeds[index].queue == decode.queue) {
        used[index] += static_cast<double>(last - first);
      }
    }
    total += static_cast<double>(last - first);
  }
  const double span = static_cast<double>(window.last - window.first);
  std::printf("window %llu to %llu, engines busy %.3f\n", static_cast<unsigned long long>(window.first),
              static_cast<unsigned long long>(window.last), total / (2.0 * span));
  std::printf("queue weight jobs engine_cycles share weighted_share fraction\n");
  std::vector<std::string> missed;
  for (size_t index = 0; index < feeds.size(); index++) {
    const Feed& feed = feeds[index];
    const double share = total > 0.0 ? used[index] / total : 0.0;
    const double owed = static_cast<double>(feed.weight) / weight_total;
    std::printf("%5d %6d %4zu %13.0f %5.3f %14.3f %8.3f\n", feed.queue, feed.weight, feed.ids.size(),
                used[index], share, owed, share / owed);
    if (share < 0.95 * owed) {
      char figure[120];
      std::snprintf(figure, sizeof(figure), "queue %d got %.1f%% of the engine cycles against at least %.1f%%",
                    feed.queue, 100.0 * share, 95.0 * owed);
      missed.push_back(figure);
    }
  }
  return missed;
}

void report_shares(TestBench& bench, const std::vector<std::string>& missed) {
  for (const std::string& figure : missed) {
    bench.env.sim().miss("share", figure);
  }
}

// two weight-1 queues, one of short and one of long decodes, both backlogged
void run_short_long(TestBench& bench, bool cells_in_turn) {
  Env& env = bench.env;
  env.start();
  JobFields fields;
  fields.harq_en = false;
  fields.et_en = false;

  const TransportBlock& small = bench.tb_for_zc(2, 64, 1);
  const Transmission small_tx = tx_rate(small, 0.5, 2, 4.0);
  JobFields short_fields = fields;
  {
    const Job probe = bench.make_job(0, small, 0, small_tx, fields);
    const gdr::CbGeometry geom = gdr::geometry_of(probe.desc);
    const gdr::Recovered fresh = gdr::rate_recover(geom, 0, small_tx.qm, probe.llrs);
    const int budget = Env::iteration_budget(2, gdr::active_layers(geom, fresh.highest));
    short_fields.iter_limit = std::max(1, std::min(31, (380 + budget / 2) / budget));
  }
  const TransportBlock& large = bench.tb_for_zc(1, 384, 1);
  const Transmission large_tx = tx_rate(large, 1.0 / 3.0, 2, 2.0);
  JobFields long_fields = fields;
  long_fields.iter_limit = 31;

  std::vector<Feed> feeds(2);
  feeds[0].queue = 0;
  feeds[0].depth = 16;
  feeds[0].next = [&] { return bench.make_job(0, small, 0, small_tx, short_fields); };
  feeds[1].queue = 1;
  feeds[1].depth = 5;
  feeds[1].next = [&] { return bench.make_job(1, large, 0, large_tx, long_fields); };
  for (Feed& feed : feeds) {
    QueueSetup setup;
    setup.weight = feed.weight;
    setup.pool_share = std::max(32, feed.depth * pool_pages(feed.next()));
    env.setup_queue(feed.queue, setup);
  }

  // A demapper serving several cells sends beats of every cell in turn. Whole jobs in posting order
  // hold a short job's beats behind up to five long jobs.
  if (!env.look_aside()) {
    env.llr()->round_robin = cells_in_turn;
  }
  Window window;
  const std::vector<Decode> decodes = run_backlog(bench, feeds, 240000, window);
  for (const Feed& feed : feeds) {
    uint64_t cycles = 0;
    for (int id : feed.ids) {
      cycles += env.job(id).cpl.cycles;
    }
    std::printf("queue %d: %zu jobs, %.0f decode cycles each\n", feed.queue, feed.ids.size(),
                static_cast<double>(cycles) / static_cast<double>(feed.ids.size()));
  }
  report_shares(bench, short_queues(feeds, decodes, window));
}

void test_sched_short_long(TestBench& bench) { run_short_long(bench, true); }

void test_sched_short_long_ordered(TestBench& bench) { run_short_long(bench, false); }

// a queue whose blocks alternate between early termination and the iteration
// cap, so its scale changes with every decode, against a queue of steady blocks
void test_sched_scale_swing(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  const TransportBlock& large = bench.tb_for_zc(1, 384, 1);
  const Transmission clean = tx_rate(large, 1.0 / 3.0, 2, 6.0);
  const Transmission noisy = tx_rate(large, 1.0 / 3.0, 2, -8.0);
  JobFields swing;
  swing.harq_en = false;
  swing.iter_limit = 31;
  JobFields steady;
  steady.harq_en = false;
  steady.et_en = false;
  steady.iter_limit = 8;

  std::vector<Feed> feeds(2);
  int posted = 0;
  feeds[0].queue = 0;
  feeds[0].depth = 6;
  feeds[0].next = [&] { return bench.make_job(0, large, 0, posted++ % 2 ? noisy : clean, swing); };
  feeds[1].queue = 1;
  feeds[1].depth = 6;
  feeds[1].next = [&] { return bench.make_job(1, large, 0, clean, steady); };
  for (Feed& feed : feeds) {
    QueueSetup setup;
    setup.pool_share = std::max(32, feed.depth * pool_pages(feed.next()));
    env.setup_queue(feed.queue, setup);
  }
  posted = 0;

  Window window;
  const std::vector<Decode> decodes = run_backlog(bench, feeds, 240000, window);
  int early = 0;
  int capped = 0;
  for (int id : feeds[0].ids) {
    const gdr::Completion& cpl = env.job(id).cpl;
    early += cpl.iterations < 31;
    capped += cpl.iterations == 31;
  }
  std::printf("queue 0: %d blocks terminated early, %d ran to the cap\n", early, capped);
  const std::vector<std::string> missed = short_queues(feeds, decodes, window);

  // both queues stay backlogged, so an engine may run empty only for a job
  // the placement margin held back, and then for at most that job's own load
  int over_total = 0;
  uint64_t over_shortest = 0;
  uint64_t over_longest = 0;
  for (int engine = 0; engine < 2; engine++) {
    std::vector<Decode> list;
    for (const Decode& decode : decodes) {
      if (decode.engine == engine) {
        list.push_back(decode);
      }
    }
    std::sort(list.begin(), list.end(),
              [](const Decode& a, const Decode& b) { return a.start < b.start; });
    uint64_t idle = 0;
    uint64_t worst = 0;
    int over = 0;
    for (size_t index = 1; index < list.size(); index++) {
      const Decode& before = list[index - 1];
      const Decode& after = list[index];
      if (before.done < window.first || after.start > window.last || after.start < before.done) {
        continue;
      }
      const uint64_t gap = after.start - before.done;
      idle += gap;
      worst = std::max(worst, gap);
      if (gap > static_cast<uint64_t>(after.fe)) {
        over++;
        over_shortest = over_total + over == 1 ? gap : std::min(over_shortest, gap);
        over_longest = std::max(over_longest, gap);
        std::printf("engine %d empty for %llu cycles before a job of queue %d with a load of %d\n",
                    engine, static_cast<unsigned long long>(gap), after.queue, after.fe);
      }
    }
    std::printf("engine %d: %zu decodes, %llu cycles empty, longest %llu\n", engine, list.size(),
                static_cast<unsigned long long>(idle), static_cast<unsigned long long>(worst));
    over_total += over;
  }
  require(bench, early > 4 && capped > 4, "queue 0 did not alternate between early termination and the cap");
  report_shares(bench, missed);
  if (over_total != 0) {
    env.sim().miss("engine_gap", "an engine ran empty " + std::to_string(over_total) +
                                     " times for longer than the load of the job that started next (" +
                                     std::to_string(over_shortest) + " to " + std::to_string(over_longest) +
                                     " cycles)");
  }
}

}  // namespace

std::vector<TestCase> sched_tests() {
  return {
      {"sched_short_long", "two weight-1 queues of short and long decodes, both backlogged", true,
       true, test_sched_short_long},
      {"sched_short_long_ordered", "the same with the LLRs of whole jobs in posting order", false,
       true, test_sched_short_long_ordered},
      {"sched_scale_swing", "a queue alternating early termination and the iteration cap", true,
       true, test_sched_scale_swing},
  };
}

}  // namespace gdr_tb
