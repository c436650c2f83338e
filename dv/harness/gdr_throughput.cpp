#include <algorithm>
#include <cstdio>
#include <memory>
#include <stdexcept>
#include <utility>

#include "gdr_probes.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

constexpr int kPoolPages = 512;
constexpr int kHarqPages = 1024;

// traffic of one queue: transport blocks on rotating HARQ processes
struct Flow {
  int queue = 0;
  int bg = 1;
  int zc = 384;
  double rate = 0.5;
  int qm = 2;
  double snr_db = 100.0;
  std::vector<int> rvs{0};
  // every transmission after the first of each process is rv0 again on the
  // same process and new-data indicator, so it combines with stored soft bits
  bool retransmit = false;
  int processes = 16;
  int depth = 16;
  int weight = 1;
  JobFields fields;

  // state
  std::unique_ptr<TestBench> bench;
  int pool_pages = 0;
  int pool_share = 0;
  std::vector<const TransportBlock*> tb;
  std::vector<bool> ndi;
  std::vector<int> holder;
  std::vector<int> ids;
  // job of the same process posted before each job, -1 for a fresh one
  std::vector<int> previous;
  int sent = 0;
  int total = 0;
  int warmup = 0;
};

std::vector<Flow> mix_flows(const std::string& mix, const std::vector<int>& weights) {
  std::vector<Flow> flows;
  if (mix == "retx13") {
    // one backlogged queue per weight
    const int queues = std::max(1, static_cast<int>(weights.size()));
    for (int q = 0; q < queues; q++) {
      Flow flow;
      flow.queue = q;
      flow.rate = 1.0 / 3.0;
      flow.snr_db = -8.0;
      flow.retransmit = true;
      flow.fields.et_en = false;
      flow.fields.iter_limit = 4;
      flows.push_back(std::move(flow));
    }
  } else if (mix == "retx89") {
    const int queues = std::max(1, static_cast<int>(weights.size()));
    for (int q = 0; q < queues; q++) {
      Flow flow;
      flow.queue = q;
      flow.rate = 8.0 / 9.0;
      flow.qm = 8;
      flow.snr_db = -8.0;  // never converges, so the soft bits stay stored
      flow.retransmit = true;
      flow.fields.et_en = false;
      flow.fields.iter_limit = 4;
      flows.push_back(std::move(flow));
    }
  } else if (mix == "rate13") {
    for (int bg = 1; bg <= 2; bg++) {
      Flow flow;
      flow.queue = bg - 1;
      flow.bg = bg;
      flow.rate = 1.0 / 3.0;
      flow.snr_db = 1.0;
      flow.depth = 8;
      flows.push_back(std::move(flow));
    }
  } else if (mix == "mixed") {
    struct Entry {
      int bg;
      int zc;
      double rate;
      int qm;
      double snr_db;
    };
    const Entry table[] = {
        {1, 384, 0.5, 4, 5.0}, {2, 384, 1.0 / 3.0, 2, 0.5}, {1, 192, 2.0 / 3.0, 6, 10.0},
        {2, 128, 0.5, 4, 4.5}, {1, 384, 0.75, 8, 15.0},     {2, 256, 0.4, 2, 1.0},
        {1, 96, 1.0 / 3.0, 2, 0.0}, {2, 64, 2.0 / 3.0, 6, 10.0},
    };
    for (int q = 0; q < 8; q++) {
      const Entry& entry = table[q];
      Flow flow;
      flow.queue = q;
      flow.bg = entry.bg;
      flow.zc = entry.zc;
      flow.rate = entry.rate;
      flow.qm = entry.qm;
      flow.snr_db = entry.snr_db;
      flow.rvs = {0, 2};
      flow.processes = 12;
      flow.depth = 6;
      flows.push_back(std::move(flow));
    }
  } else {
    throw std::invalid_argument("unknown mix " + mix + " (retx89, retx13, rate13 or mixed)");
  }
  if (!weights.empty() && weights.size() != flows.size()) {
    throw std::invalid_argument("mix " + mix + " has " + std::to_string(flows.size()) + " queues, so --weights takes " +
                                std::to_string(flows.size()) + " values");
  }
  for (size_t q = 0; q < weights.size(); q++) {
    flows[q].weight = weights[q];
  }
  return flows;
}

// Front-end loads into the engine banks: cycles with a column written into either engine,
// and jobs whose bank is loaded
class LoadWatch : public Agent {
 public:
  explicit LoadWatch(Sim& sim) : sim_(sim) { sim.add(this); }

  void sample() override {
    if (sim_.in_reset()) {
      return;
    }
    const CoreProbes& probes = sim_.dut().probes;
    load_cycles += (probes.trace & kLoadBits) != 0;
    loaded_jobs += (probes.trace & kLoadedBit) != 0;
    decodes += probes.done[0] + probes.done[1];
  }

  uint64_t load_cycles = 0;
  uint64_t loaded_jobs = 0;
  uint64_t decodes = 0;

 private:
  // load0, load1 and loaded of the core trace
  static constexpr uint32_t kLoadBits = 3u << 8;
  static constexpr uint32_t kLoadedBit = 1u << 10;

  Sim& sim_;
};

// process and rv of transmission k: rv0 of half the processes, then the next
// rv of the same half, then the other half
void schedule_of(const Flow& flow, int k, int& process, int& rv_index) {
  const int rounds = static_cast<int>(flow.rvs.size());
  const int group = rounds > 1 ? flow.processes / 2 : flow.processes;
  const int per_group = group * rounds;
  const int g = k / per_group;
  const int within = k % per_group;
  rv_index = within / group;
  process = (g * group) % flow.processes + within % group;
}

}  // namespace

int run_throughput(Env& env, const ThroughputRun& run) {
  env.start();
  env.strict_harq = false;
  env.stream_delay_max = 0;
  CoreWatch watch(env.sim());
  LoadWatch loads(env.sim());
  std::unique_ptr<CoreTrace> trace;
  if (run.trace_last > 0) {
    trace.reset(new CoreTrace(env.sim(), run.trace_first, run.trace_last));
  }
  std::vector<Flow> flows = mix_flows(run.mix, run.weights);
  const int queues = static_cast<int>(flows.size());
  const int harq_quota = kHarqPages / queues;
  const int blocks = run.blocks > 0 ? run.blocks : (run.mix == "mixed" ? 256 : 160);
  // At unequal weights a queue posts while the run has blocks left, so every queue stays
  // backlogged and the heavier queue decodes more of them.
  const bool shared_budget = !run.weights.empty();
  int budget = blocks;
  int weight_total = 0;
  for (Flow& flow : flows) {
    weight_total += flow.weight;
    flow.tb.assign(static_cast<size_t>(flow.processes), nullptr);
    flow.ndi.assign(static_cast<size_t>(flow.processes), false);
    flow.holder.assign(static_cast<size_t>(flow.processes), -1);
    flow.total = blocks / queues;
    flow.warmup = flow.retransmit ? flow.processes : 0;
    // each queue draws its own blocks and noise, so both builds see the same jobs
    flow.bench.reset(new TestBench(env));
    flow.bench->rng = Rng(env.options().seed * 104729 + static_cast<uint64_t>(flow.queue));
    const TransportBlock& sample = flow.bench->tb_for_zc(flow.bg, flow.zc, 1);
    flow.pool_pages = (e_for_rate(sample, flow.rate, flow.qm) + gdr::kPoolPageLlrs - 1) / gdr::kPoolPageLlrs;
    // every process of a retransmitting queue keeps its pages, so the processes fit the quota
    if (flow.retransmit) {
      const int pages = (sample.n() + gdr::kHarqPageLlrs - 1) / gdr::kHarqPageLlrs;
      flow.processes = std::min(flow.processes, harq_quota / pages);
      flow.warmup = flow.processes;
    }
  }

  // The pool is split evenly at equal weights. At unequal weights every queue keeps room for two
  // jobs and the rest follows the weights, so a heavier queue holds enough jobs to use its weight.
  int floor_pages = kPoolPages / queues;
  if (shared_budget) {
    floor_pages = 0;
    for (const Flow& flow : flows) {
      floor_pages = std::max(floor_pages, 2 * flow.pool_pages);
    }
  }
  for (Flow& flow : flows) {
    flow.pool_share = floor_pages;
    if (shared_budget) {
      flow.pool_share += (kPoolPages - queues * floor_pages) * flow.weight / weight_total;
    }
    QueueSetup setup;
    setup.weight = flow.weight;
    setup.harq_quota = harq_quota;
    setup.pool_share = flow.pool_share;
    setup.slot_limit = 8;
    env.setup_queue(flow.queue, setup);
  }

  int last_e = 0;
  auto post_next = [&](Flow& flow) {
    const int k = flow.sent;
    int process = 0;
    int rv_index = 0;
    if (k < flow.warmup) {
      process = k;
    } else {
      schedule_of(flow, flow.retransmit ? k - flow.warmup : k, process, rv_index);
    }
    const size_t p = static_cast<size_t>(process);
    const int holder = flow.holder[p];
    if (holder >= 0 && !env.job(holder).done) {
      return false;
    }
    // the pool pages of the jobs in flight stay within the share, so the
    // inline stream never overruns it
    int in_flight = 0;
    for (int id : flow.ids) {
      in_flight += !env.job(id).done;
    }
    if (in_flight >= flow.depth || (in_flight + 1) * flow.pool_pages > flow.pool_share) {
      return false;
    }
    const bool fresh = flow.retransmit ? k < flow.warmup : rv_index == 0;
    if (fresh) {
      flow.tb[p] = &flow.bench->tb_for_zc(flow.bg, flow.zc, 1);
      flow.ndi[p] = !flow.ndi[p];
    }
    const TransportBlock& tb = *flow.tb[p];
    Transmission tx;
    tx.rv = flow.rvs[static_cast<size_t>(rv_index)];
    tx.qm = flow.qm;
    tx.e = e_for_rate(tb, flow.rate, flow.qm);
    tx.snr_db = flow.snr_db;
    JobFields fields = flow.fields;
    fields.harq_proc = process;
    fields.ndi = flow.ndi[p];
    const int id = env.submit(flow.bench->make_job(flow.queue, tb, 0, tx, fields));
    last_e = tx.e;
    flow.previous.push_back(fresh ? -1 : holder);
    flow.holder[p] = id;
    flow.ids.push_back(id);
    flow.sent++;
    return true;
  };

  // warm-up transmissions store soft bits and are not measured
  bool warming = false;
  for (Flow& flow : flows) {
    while (flow.sent < flow.warmup) {
      warming = true;
      if (!post_next(flow)) {
        env.step(8);
      }
    }
  }
  if (warming) {
    env.wait_idle(20000000, "the warm-up transmissions");
  }

  size_t first_measured = 0;
  for (const Flow& flow : flows) {
    first_measured += flow.ids.size();
  }
  std::vector<int> measured;
  uint64_t measured_llrs = 0;
  const uint64_t began = env.sim().cycle();
  const uint64_t busy_before[2] = {watch.busy_cycles[0], watch.busy_cycles[1]};
  const uint64_t both_before = watch.both_busy_cycles;
  const uint64_t load_cycles_before = loads.load_cycles;
  const uint64_t loaded_before = loads.loaded_jobs;
  const uint64_t decodes_before = loads.decodes;
  std::vector<uint64_t> combines_before(watch.combines, watch.combines + 16);
  std::vector<uint64_t> hits_before(watch.ahead_hits, watch.ahead_hits + 16);
  bool left = true;
  while (left) {
    left = false;
    for (Flow& flow : flows) {
      if (shared_budget) {
        while (budget > 0 && post_next(flow)) {
          measured.push_back(flow.ids.back());
          measured_llrs += static_cast<uint64_t>(last_e);
          budget--;
        }
        left = budget > 0;
        continue;
      }
      while (flow.sent < flow.warmup + flow.total && post_next(flow)) {
        measured.push_back(flow.ids.back());
        measured_llrs += static_cast<uint64_t>(last_e);
      }
      left = left || flow.sent < flow.warmup + flow.total;
    }
    env.step(8);
  }
  env.wait_idle(50000000, "every block of the throughput run");
  const double elapsed = static_cast<double>(env.sim().cycle() - began);
  const double busy[2] = {(watch.busy_cycles[0] - busy_before[0]) / elapsed,
                          (watch.busy_cycles[1] - busy_before[1]) / elapsed};
  const double both = (watch.both_busy_cycles - both_before) / elapsed;
  env.check_end();

  std::vector<uint64_t> done;
  int not_ok = 0;
  for (int id : measured) {
    const Job& job = env.job(id);
    done.push_back(job.completed);
    not_ok += job.cpl.status != gdr::kStOk;
  }
  std::sort(done.begin(), done.end());

  // A retransmission combined when its process held the soft bits of the transmission before
  // it and it stored in place. The model combines exactly then, and the decoded bits are
  // compared with it. The COMBINE answers seen by the core probe are printed beside the count
  // and not checked, because the probe can miss an answer when two requests follow closely.
  int retransmissions = 0;
  int combined = 0;
  uint64_t answered = 0;
  uint64_t hits = 0;
  for (const Flow& flow : flows) {
    if (!flow.retransmit) {
      continue;
    }
    int queue_combined = 0;
    for (size_t k = static_cast<size_t>(flow.warmup); k < flow.ids.size(); k++) {
      const int before = flow.previous[k];
      const Job& job = env.job(flow.ids[k]);
      queue_combined += before >= 0 && env.job(before).cpl.status == gdr::kStOk && env.job(before).cpl.harq_stored &&
                        job.cpl.status == gdr::kStOk && job.cpl.harq_stored;
    }
    const int queue_total = static_cast<int>(flow.ids.size()) - flow.warmup;
    std::printf("queue %d weight %d: %d of %d retransmissions combined with stored soft bits\n", flow.queue,
                flow.weight, queue_combined, queue_total);
    retransmissions += queue_total;
    combined += queue_combined;
    answered += watch.combines[flow.queue] - combines_before[flow.queue];
    hits += watch.ahead_hits[flow.queue] - hits_before[flow.queue];
  }
  if (retransmissions > 0) {
    std::printf("combined %d of %d retransmissions, %llu COMBINE answers, %llu served from the prefetch buffer\n",
                combined, retransmissions, static_cast<unsigned long long>(answered),
                static_cast<unsigned long long>(hits));
    if (combined != retransmissions) {
      env.sim().fail("a retransmission of the mix did not combine, so the mix is not the one specified");
      return 1;
    }
  }
  if (done.size() < 20 || not_ok != 0) {
    env.sim().fail(std::to_string(not_ok) + " of " + std::to_string(done.size()) +
                   " measured blocks did not decode, so the rate is not measured");
    return 1;
  }
  // the first tenth fills the pipeline and is left out
  const size_t skip = done.size() / 10;
  const double span = static_cast<double>(done.back() - done[skip]);
  const double rate = 1000.0 * static_cast<double>(done.size() - 1 - skip) / span;
  std::printf("mix %s: %zu queues, %zu blocks after %zu warm-up blocks, %.0f cycles\n", run.mix.c_str(),
              flows.size(), measured.size(), first_measured, span);
  std::printf("engines busy %.1f%% and %.1f%% of the measured run, both at once %.1f%%\n", 100.0 * busy[0],
              100.0 * busy[1], 100.0 * both);
  std::printf("throughput %s %.4f code blocks per 1000 cycles\n", run.mix.c_str(), rate);

  // Two engines that decode back to back take 2E LLRs per decode time, whatever feeds them.
  if (run.mix == "retx89") {
    const double llrs = static_cast<double>(measured_llrs) / static_cast<double>(measured.size());
    const uint64_t decodes = loads.decodes - decodes_before;
    const uint64_t loaded = loads.loaded_jobs - loaded_before;
    if (decodes == 0 || loaded == 0) {
      env.sim().fail("no decode or load in the measured run, so the LLR rate is not measured");
      return 1;
    }
    const double decode_cycles =
        static_cast<double>(watch.busy_cycles[0] - busy_before[0] + watch.busy_cycles[1] - busy_before[1]) /
        static_cast<double>(decodes);
    const double load_cycles = static_cast<double>(loads.load_cycles - load_cycles_before) / static_cast<double>(loaded);
    std::printf(
        "llr rate 8/9: %.0f LLRs per job, %.1f decode cycles and %.1f load cycles per job over %llu decodes, "
        "two engines consume %.1f LLRs per cycle, %.1f with each load added to its decode, the run delivered "
        "%.1f, the inline stream 32\n",
        llrs, decode_cycles, load_cycles, static_cast<unsigned long long>(decodes), 2.0 * llrs / decode_cycles,
        2.0 * llrs / (decode_cycles + load_cycles), llrs * rate / 1000.0);
  }
  return env.sim().failures() == 0 ? 0 : 1;
}

}  // namespace gdr_tb
