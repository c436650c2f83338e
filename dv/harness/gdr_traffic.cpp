#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>

#include "gdr_latency.h"
#include "gdr_regs.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

double percentile(std::vector<uint64_t> values, double fraction) {
  if (values.empty()) {
    return 0.0;
  }
  std::sort(values.begin(), values.end());
  const size_t rank = static_cast<size_t>(std::ceil(fraction * static_cast<double>(values.size())));
  return static_cast<double>(values[std::min(values.size() - 1, rank == 0 ? 0 : rank - 1)]);
}

// one transmission of one transport block of a vector file
struct VectorUnit {
  const TransportBlock* tb = nullptr;
  int transmission = 0;
  std::vector<const gdr::VecJob*> jobs;
  std::vector<int> ids;
};

// cycles each queue's decodes held an engine, from the start and done handshakes
class EngineUse : public Agent {
 public:
  explicit EngineUse(Sim& sim) : sim_(sim) { sim.add(this); }

  void sample() override {
    if (sim_.in_reset()) {
      return;
    }
    const CoreProbes& probes = sim_.dut().probes;
    for (int e = 0; e < 2; e++) {
      if (running_[e] >= 0) {
        cycles[running_[e]]++;
      }
      if (probes.done[e]) {
        running_[e] = -1;
      }
      if (probes.start[e]) {
        running_[e] = static_cast<int>(probes.start_jid[e] >> 5);
      }
    }
  }

  uint64_t cycles[kQueues] = {};

 private:
  Sim& sim_;
  int running_[2] = {-1, -1};
};

}  // namespace

int run_vectors(Env& env, const VectorRun& run) {
  const gdr::VectorSet set = gdr::read_vectors(run.path);
  std::printf("%s: %zu transport blocks, %zu jobs, generator seed %llu\n", run.path.c_str(),
              set.tbs.size(), set.jobs.size(), static_cast<unsigned long long>(set.seed));

  // payloads of the file, for the comparison with the transmitted bits
  std::map<uint32_t, TransportBlock> blocks;
  for (const gdr::VecTransportBlock& vec : set.tbs) {
    TransportBlock tb;
    tb.id = vec.id;
    tb.bg = vec.bg;
    tb.a = vec.a;
    tb.seg = gdr::segment(vec.bg, vec.a);
    tb.payload = vec.payload;
    blocks[vec.id] = tb;
  }

  // transmissions in file order, each transport block on one queue
  std::map<uint32_t, int> queue_of;
  std::vector<std::vector<VectorUnit>> units(static_cast<size_t>(run.queues));
  for (const gdr::VecJob& job : set.jobs) {
    if (queue_of.count(job.tb_id) == 0) {
      const int next = static_cast<int>(queue_of.size()) % run.queues;
      queue_of[job.tb_id] = next;
    }
    std::vector<VectorUnit>& list = units[static_cast<size_t>(queue_of[job.tb_id])];
    VectorUnit* unit = nullptr;
    for (VectorUnit& candidate : list) {
      if (candidate.tb->id == job.tb_id && candidate.transmission == job.transmission) {
        unit = &candidate;
      }
    }
    if (unit == nullptr) {
      list.push_back(VectorUnit());
      unit = &list.back();
      unit->tb = &blocks.at(job.tb_id);
      unit->transmission = job.transmission;
    }
    unit->jobs.push_back(&job);
  }

  env.start();
  env.strict_harq = false;
  EngineUse use(env.sim());
  const int pages = env.total_pages() / run.queues;
  for (int q = 0; q < run.queues; q++) {
    QueueSetup setup;
    setup.weight = q < static_cast<int>(run.weights.size()) ? run.weights[static_cast<size_t>(q)] : 1;
    setup.harq_quota = pages;
    env.setup_queue(q, setup);
  }

  // a transmission waits for the earlier transmission of its block and for
  // its process, which each block keeps to itself
  std::vector<size_t> cursor(static_cast<size_t>(run.queues), 0);
  std::map<std::pair<int, uint32_t>, int> process_of;
  std::map<std::pair<int, int>, bool> ndi_of;
  std::map<std::pair<int, int>, std::vector<int>> busy;
  auto all_done = [&env](const std::vector<int>& ids) {
    for (int id : ids) {
      if (!env.job(id).done) {
        return false;
      }
    }
    return true;
  };
  bool work = true;
  while (work) {
    work = false;
    for (int q = 0; q < run.queues; q++) {
      std::vector<VectorUnit>& list = units[static_cast<size_t>(q)];
      size_t& next = cursor[static_cast<size_t>(q)];
      if (next >= list.size()) {
        continue;
      }
      work = true;
      VectorUnit& unit = list[next];
      const std::pair<int, uint32_t> key(q, unit.tb->id);
      if (process_of.count(key) == 0) {
        process_of[key] = static_cast<int>(process_of.size()) % gdr::kHarqProcs;
      }
      const int proc = process_of[key];
      std::vector<int>& holder = busy[std::make_pair(q, proc)];
      if (!all_done(holder)) {
        continue;
      }
      bool& ndi = ndi_of[std::make_pair(q, proc)];
      if (unit.transmission == 0) {
        ndi = !ndi;
      }
      for (const gdr::VecJob* vec : unit.jobs) {
        Job job;
        job.queue = q;
        job.desc = vec->desc;
        job.desc.tag = 0;
        job.desc.harq_proc = proc;
        job.desc.ndi = ndi;
        job.llrs = vec->llrs;
        job.tb = unit.tb;
        unit.ids.push_back(env.submit(job, false));
      }
      env.doorbell(q);
      holder = unit.ids;
      next++;
    }
    env.step(8);
  }
  env.wait_idle(50000000, "every vector job to complete");
  env.check_end();

  int passed = 0;
  int total = 0;
  for (const std::vector<VectorUnit>& list : units) {
    for (const VectorUnit& unit : list) {
      const Job& last = env.job(unit.ids.back());
      total++;
      passed += last.cpl.status == gdr::kStOk && last.cpl.tb_crc_ok;
    }
  }
  std::printf("%d of %d transmissions passed the transport-block CRC\n", passed, total);
  uint64_t used = 0;
  int weight_total = 0;
  for (int q = 0; q < run.queues; q++) {
    used += use.cycles[q];
    weight_total += std::max(1, env.queue_setup(q).weight);
  }
  std::printf("queue weight completions tbs_compared engine_cycles share weighted_share reported_cycles\n");
  for (int q = 0; q < run.queues; q++) {
    const QueueTotals& totals = env.totals(q);
    const int weight = env.queue_setup(q).weight;
    std::printf("%5d %6d %11llu %12llu %13llu %5.3f %14.3f %15llu\n", q, weight,
                static_cast<unsigned long long>(totals.completed),
                static_cast<unsigned long long>(totals.tbs_checked),
                static_cast<unsigned long long>(use.cycles[q]),
                used > 0 ? static_cast<double>(use.cycles[q]) / static_cast<double>(used) : 0.0,
                static_cast<double>(std::max(1, weight)) / weight_total,
                static_cast<unsigned long long>(totals.cycles));
  }
  return env.sim().failures() == 0 ? 0 : 1;
}

namespace {

struct FairQueue {
  int weight = 1;
  double offered = 1.0;
  int blocks = 0;
  int in_flight_limit = 1;
  uint64_t interval = 0;
  uint64_t next_arrival = 0;
  int arrived = 0;
  std::deque<uint64_t> backlog;  // arrival cycles not yet posted
  std::vector<std::pair<int, uint64_t>> posted;  // job and arrival cycle
  int next_proc = 0;
  std::vector<int> proc_job;
  std::vector<bool> ndi;
};

struct FairBlock {
  const TransportBlock* tb = nullptr;
  Transmission tx;
};

}  // namespace

int run_fair(Env& env, const FairRun& run) {
  TestBench bench(env);
  env.start();
  LatencyLog& latency_log = LatencyLog::instance();
  latency_log.attach(&env.sim());
  latency_log.clear();
  env.strict_harq = false;
  if (!env.look_aside()) {
    // the demapper serves the queues in turn
    env.llr()->round_robin = true;
  }
  const bool inline_build = !env.look_aside();
  const int queues = run.queues;
  const int flood = run.flood_queue;
  const int iterations = run.iterations;
  const int max_decode = iterations * Env::iteration_budget(1, gdr::graph_rows(1));

  // flooding blocks are maximum BG1 decodes, the others are shorter
  const TransportBlock& large = bench.tb_for_zc(1, 384, 1);
  FairBlock flood_block{&large, Transmission()};
  flood_block.tx.qm = 2;
  flood_block.tx.e = large.n() - large.seg.f;
  flood_block.tx.snr_db = 1.0;
  FairBlock other_block{&large, Transmission()};
  other_block.tx.qm = 2;
  other_block.tx.e = 21120;
  other_block.tx.snr_db = 2.0;

  std::vector<FairQueue> fair(static_cast<size_t>(queues));
  double offered_total = 0.0;
  int weight_total = 0;
  for (int q = 0; q < queues; q++) {
    FairQueue& entry = fair[static_cast<size_t>(q)];
    entry.offered = q == flood ? run.offered : 1.0;
    entry.in_flight_limit = inline_build ? (q == flood ? 4 : 2) : (q == flood ? 16 : 4);
    entry.proc_job.assign(gdr::kHarqProcs, -1);
    entry.ndi.assign(gdr::kHarqProcs, false);
    offered_total += entry.offered;
    weight_total += entry.weight;
    QueueSetup setup;
    setup.weight = entry.weight;
    setup.harq_quota = env.total_pages() / queues;
    if (inline_build) {
      setup.pool_share = q == flood ? 160 : 32;
    }
    env.setup_queue(q, setup);
  }

  auto block_cycles = [&](int q) {
    const FairBlock& block = q == flood ? flood_block : other_block;
    const gdr::CbGeometry geom = [&] {
      gdr::Descriptor desc = make_cb_job(*block.tb, 0, block.tx, 1).desc;
      return gdr::geometry_of(desc);
    }();
    const std::vector<int8_t> llrs = make_cb_job(*block.tb, 0, block.tx, 1).llrs;
    const gdr::Recovered fresh = gdr::rate_recover(geom, 0, block.tx.qm, llrs);
    return iterations * Env::iteration_budget(1, gdr::active_layers(geom, fresh.highest));
  };

  auto post = [&](int q, uint64_t arrival, std::vector<std::pair<int, uint64_t>>& into) {
    FairQueue& entry = fair[static_cast<size_t>(q)];
    const FairBlock& block = q == flood ? flood_block : other_block;
    const int proc = entry.next_proc;
    entry.next_proc = (entry.next_proc + 1) % gdr::kHarqProcs;
    entry.ndi[static_cast<size_t>(proc)] = !entry.ndi[static_cast<size_t>(proc)];
    JobFields fields;
    fields.harq_proc = proc;
    fields.ndi = entry.ndi[static_cast<size_t>(proc)];
    fields.et_en = false;
    fields.iter_limit = iterations;
    Transmission tx = block.tx;
    const int id = env.submit(bench.make_job(q, *block.tb, 0, tx, fields));
    entry.proc_job[static_cast<size_t>(proc)] = id;
    into.push_back(std::make_pair(id, arrival));
  };
  auto in_flight = [&](const std::vector<std::pair<int, uint64_t>>& jobs) {
    int count = 0;
    for (const auto& job : jobs) {
      count += !env.job(job.first).done;
    }
    return count;
  };
  auto can_post = [&](int q, const std::vector<std::pair<int, uint64_t>>& jobs) {
    const FairQueue& entry = fair[static_cast<size_t>(q)];
    const int holder = entry.proc_job[static_cast<size_t>(entry.next_proc)];
    return in_flight(jobs) < entry.in_flight_limit && (holder < 0 || env.job(holder).done);
  };

  // latency of one weight-1 queue when it runs alone
  const int probe = flood == 0 ? 1 : 0;
  std::vector<std::pair<int, uint64_t>> alone;
  const int alone_blocks = 20;
  for (int i = 0; i < alone_blocks; i++) {
    const uint64_t arrival = env.sim().cycle();
    post(probe, arrival, alone);
    env.wait_idle(10000000, "a block of the queue running alone");
    env.step(200);
  }
  std::vector<uint64_t> alone_latency;
  for (const auto& job : alone) {
    alone_latency.push_back(env.job(job.first).completed - job.second);
  }
  const double alone_p99 = percentile(alone_latency, 0.99);

  // latency parts of every job, from the events of the scheduler probe
  int unsplit = 0;
  auto collect = [&](const std::vector<std::pair<int, uint64_t>>& jobs, std::vector<std::vector<uint64_t>>& into,
                     std::vector<std::vector<uint64_t>>& front) {
    into.assign(kLatencyParts, std::vector<uint64_t>());
    front.assign(kFrontParts, std::vector<uint64_t>());
    for (const auto& posted : jobs) {
      const Job& job = env.job(posted.first);
      LatencyMarks marks;
      uint64_t parts[kLatencyParts];
      if (!latency_log.take(job.queue, job.ring_index, marks) ||
          !LatencyLog::split(marks, posted.second, job.completed, parts)) {
        unsplit++;
        continue;
      }
      for (int part = 0; part < kLatencyParts; part++) {
        into[static_cast<size_t>(part)].push_back(parts[part]);
      }
      unsplit += !add_front_split(marks, Posting{posted.second, job.posted, job.doorbell}, front);
    }
  };
  std::vector<std::vector<std::vector<uint64_t>>> alone_parts(1);
  std::vector<std::vector<std::vector<uint64_t>>> alone_front(1);
  collect(alone, alone_parts[0], alone_front[0]);

  // flood
  for (int q = 0; q < queues; q++) {
    FairQueue& entry = fair[static_cast<size_t>(q)];
    const double share = 2.0 * entry.weight / weight_total * entry.offered;
    entry.interval = share > 0.0 ? static_cast<uint64_t>(block_cycles(q) / share) : 0;
    entry.blocks = q == flood && run.flood_off
                       ? 0
                       : static_cast<int>(std::lround(run.blocks * entry.offered / offered_total));
    entry.next_arrival =
        env.sim().cycle() + static_cast<uint64_t>(env.rng().uniform(0, static_cast<int>(entry.interval)));
  }
  const uint64_t start = env.sim().cycle();
  uint64_t window_end = start;
  bool arriving = true;
  while (arriving) {
    arriving = false;
    for (int q = 0; q < queues; q++) {
      FairQueue& entry = fair[static_cast<size_t>(q)];
      if (entry.arrived < entry.blocks) {
        arriving = true;
        if (env.sim().cycle() >= entry.next_arrival) {
          entry.backlog.push_back(env.sim().cycle());
          entry.arrived++;
          entry.next_arrival += entry.interval;
          if (q != flood) {
            window_end = env.sim().cycle();
          }
        }
      }
      while (!entry.backlog.empty() && can_post(q, entry.posted)) {
        post(q, entry.backlog.front(), entry.posted);
        entry.backlog.pop_front();
      }
    }
    env.step(4);
  }
  while (true) {
    bool left = false;
    for (int q = 0; q < queues; q++) {
      FairQueue& entry = fair[static_cast<size_t>(q)];
      while (!entry.backlog.empty() && can_post(q, entry.posted)) {
        post(q, entry.backlog.front(), entry.posted);
        entry.backlog.pop_front();
      }
      left = left || !entry.backlog.empty();
    }
    if (!left) {
      break;
    }
    env.step(16);
  }
  env.wait_idle(100000000, "every block of the flood run");
  env.check_end();

  // results: a job counts as served when it completes within the latency
  // budget, so jobs arriving near the end of the window are left out
  const double window = static_cast<double>(window_end - start);
  const uint64_t budget = static_cast<uint64_t>(alone_p99) + static_cast<uint64_t>(max_decode);
  const uint64_t demand_end = window_end > start + budget ? window_end - budget : start;
  std::printf("engine cycles of a maximum BG1 decode at %d iterations: %d\n", iterations, max_decode);
  std::printf("queue %d alone: p99 latency %.0f cycles over %d blocks\n", probe, alone_p99, alone_blocks);
  std::vector<int> split_queues;
  std::vector<std::vector<std::vector<uint64_t>>> split_parts;
  std::vector<std::vector<std::vector<uint64_t>>> split_front;
  for (int q = 0; q < queues; q++) {
    if (fair[static_cast<size_t>(q)].posted.empty()) {
      continue;
    }
    split_queues.push_back(q);
    split_parts.push_back(std::vector<std::vector<uint64_t>>());
    split_front.push_back(std::vector<std::vector<uint64_t>>());
    collect(fair[static_cast<size_t>(q)].posted, split_parts.back(), split_front.back());
  }
  const std::string title = run.flood_off ? "flood off" : "flood";
  print_latency_split("alone", std::vector<int>(1, probe), alone_parts);
  print_front_split("alone", std::vector<int>(1, probe), alone_front);
  print_latency_split(title, split_queues, split_parts);
  print_front_split(title, split_queues, split_front);
  std::printf("queue weight offered blocks  share  served  p50_latency  p99_latency\n");
  Sim& sim = env.sim();
  std::vector<std::string> faults;
  if (unsplit != 0) {
    faults.push_back(std::to_string(unsplit) + " jobs have no complete set of scheduling events");
  }
  bool missed = false;
  char figure[160];
  for (int q = 0; q < queues; q++) {
    const FairQueue& entry = fair[static_cast<size_t>(q)];
    double served = 0.0;
    double demand = 0.0;
    double used = 0.0;
    std::vector<uint64_t> latency;
    int not_ok = 0;
    int not_stored = 0;
    for (const auto& posted : entry.posted) {
      const Job& job = env.job(posted.first);
      latency.push_back(job.completed - posted.second);
      not_ok += job.cpl.status != gdr::kStOk;
      not_stored += job.cpl.status == gdr::kStOk && !job.cpl.harq_stored;
      if (job.completed <= window_end) {
        used += job.cpl.cycles;
      }
      if (posted.second < demand_end) {
        demand += job.cpl.cycles;
        if (job.completed <= window_end) {
          served += job.cpl.cycles;
        }
      }
    }
    const double share = used / (2.0 * window);
    const double weighted = static_cast<double>(entry.weight) / weight_total;
    const double span = static_cast<double>(demand_end - start);
    const double fraction = demand > 0.0 ? served / std::min(demand, weighted * 2.0 * span) : 0.0;
    const double p50 = percentile(latency, 0.50);
    const double p99 = percentile(latency, 0.99);
    std::printf("%5d %6d %7.2f %6zu %6.3f %7.3f %12.0f %12.0f\n", q, entry.weight, entry.offered,
                entry.posted.size(), share, fraction, p50, p99);
    if (q == flood) {
      continue;
    }
    if (fraction < 0.95) {
      std::snprintf(figure, sizeof(figure), "queue %d got %.1f%% of its weighted engine cycles, below 95%%", q,
                    100.0 * fraction);
      sim.miss("share", figure);
      missed = true;
    }
    if (p99 > alone_p99 + max_decode) {
      std::snprintf(figure, sizeof(figure),
                    "queue %d p99 latency %.0f cycles is above %.0f alone plus one maximum decode (%d)", q, p99,
                    alone_p99, max_decode);
      sim.miss("p99_latency", figure);
      missed = true;
    }
    if (not_ok != 0 || not_stored != 0) {
      faults.push_back("queue " + std::to_string(q) + ": " + std::to_string(not_ok) + " jobs failed and " +
                       std::to_string(not_stored) + " lost their soft bits");
    }
  }
  if (inline_build) {
    const uint32_t drops = env.read_reg(GDR_REG_DROP_COUNT);
    if (drops != 0) {
      faults.push_back(std::to_string(drops) + " input beats were dropped");
    }
  }
  std::printf("fairness targets: %s\n", missed ? "missed" : "met");
  for (const std::string& fault : faults) {
    sim.fail(fault);
  }
  return sim.failures() == 0 && !missed ? 0 : 1;
}

}  // namespace gdr_tb
