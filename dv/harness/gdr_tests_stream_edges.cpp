#include <algorithm>
#include <cstdio>
#include <numeric>
#include <string>
#include <vector>

#include "gdr_regs.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

// reserved tuser bits name a fault for StreamTamper
constexpr int kFaultLsb = 17;

enum Fault : uint32_t {
  kFaultNone = 0,
  kFaultHole = 1,    // byte 1 of tkeep cleared
  kFaultStray = 2,   // byte 31 of tkeep set above a shorter run
  kFaultZero = 3,    // tkeep zero
  kFaultOffset = 4,  // the run of tkeep starts at byte 1
};

Transmission transmission(const TransportBlock& tb, double rate, int qm, int rv, double snr_db) {
  Transmission tx;
  tx.rv = rv;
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

void wait_jobs(TestBench& bench, const std::vector<int>& ids, uint64_t timeout = 2000000) {
  Env& env = bench.env;
  const uint64_t limit = env.sim().cycle() + timeout;
  for (int id : ids) {
    while (!env.job(id).done) {
      if (env.sim().cycle() >= limit) {
        env.sim().fail("job " + std::to_string(id) + " did not complete");
      }
      env.step(16);
    }
  }
}

std::string describe_job(const Job& job) {
  return "queue " + std::to_string(job.queue) + " ring index " + std::to_string(job.ring_index) + " (E " +
         std::to_string(job.desc.e) + ")";
}

uint32_t job_tuser(const Job& job) {
  return llr_tuser(job.queue, job.ring_index % kInlineRing, job.desc.generation);
}

int sum(const std::vector<int>& beats) { return std::accumulate(beats.begin(), beats.end(), 0); }

std::vector<int> random_split(Rng& rng, int count, int largest) {
  std::vector<int> beats;
  while (count > 0) {
    beats.push_back(std::min(count, rng.uniform(1, largest)));
    count -= beats.back();
  }
  return beats;
}

// beats of count LLRs in one of five shapes
std::vector<int> shaped_split(Rng& rng, int count, int shape) {
  std::vector<int> beats;
  switch (shape) {
    case 0:  // whole beats, then the remainder
      beats.assign(static_cast<size_t>(count / kBeatLlrs), kBeatLlrs);
      if (count % kBeatLlrs != 0) {
        beats.push_back(count % kBeatLlrs);
      }
      break;
    case 1:  // the remainder first, so every whole beat straddles two chain beats
      if (count % kBeatLlrs != 0) {
        beats.push_back(count % kBeatLlrs);
      }
      beats.insert(beats.end(), static_cast<size_t>(count / kBeatLlrs), kBeatLlrs);
      break;
    case 2:
      beats.assign(static_cast<size_t>(count), 1);
      break;
    case 3:
      beats = random_split(rng, count, kBeatLlrs);
      break;
    default:  // beats of 31, then the rest
      for (int left = count; left > 0; left -= 31) {
        beats.push_back(std::min(left, 31));
      }
      break;
  }
  return beats;
}

// Queues LLRs [first, first + sum(beats)) of a job on the input stream, with
// tlast on the final beat when last is set
void stream_piece(Env& env, int id, size_t first, const std::vector<int>& beats, bool last, uint64_t start_at,
                  uint32_t tuser) {
  const Job& job = env.job(id);
  StreamJob piece;
  piece.job = id;
  piece.tuser = tuser;
  piece.llrs.assign(job.llrs.begin() + static_cast<long>(first),
                    job.llrs.begin() + static_cast<long>(first) + sum(beats));
  piece.beat_llrs = beats;
  piece.last = last;
  piece.start_at = start_at;
  env.llr()->add(piece);
}

// every LLR of a job, from the second cycle after its doorbell
void stream_job(Env& env, int id, const std::vector<int>& beats, uint64_t delay = 0) {
  const Job& job = env.job(id);
  stream_piece(env, id, 0, beats, true, job.doorbell + 2 + delay, job_tuser(job));
}

// one beat of random LLRs that the ingress must drop
void stream_decoy(Env& env, Rng& rng, uint32_t tuser, int count, bool last, uint64_t start_at) {
  StreamJob decoy;
  decoy.tuser = tuser;
  for (int i = 0; i < count; i++) {
    decoy.llrs.push_back(static_cast<int8_t>(rng.uniform(-128, 127)));
  }
  decoy.beat_llrs = {count};
  decoy.last = last;
  decoy.start_at = start_at;
  env.llr()->add(decoy);
}

Job streamless(Job job) {
  job.stream = false;
  return job;
}

void wait_stream(Env& env, const std::string& what) {
  env.sim().wait_until([&] { return env.llr()->idle(); }, 2000000, what);
}

void check_error_status(TestBench& bench, const std::vector<uint32_t>& want) {
  for (int q = 0; q < kQueues; q++) {
    const uint32_t status = bench.env.read_reg(GDR_REG_E_STATUS(static_cast<uint32_t>(q)));
    require(bench, status == want[static_cast<size_t>(q)],
            "E_STATUS of queue " + std::to_string(q) + " reads " + hex(status) + ", expected " +
                hex(want[static_cast<size_t>(q)]));
  }
}

// Counts the beats the input stream hands over, from the first to the last
class BeatWatch : public Agent {
 public:
  explicit BeatWatch(Sim& sim) : sim_(sim), bus_(sim.dut().llr) { sim.add(this); }

  void sample() override {
    if (sim_.in_reset() || !bus_.tvalid || !bus_.tready) {
      return;
    }
    if (beats == 0) {
      first = sim_.cycle();
    }
    last = sim_.cycle();
    beats++;
    wide += bus_.tkeep != 1u ? 1 : 0;
  }

  void clear() {
    beats = 0;
    wide = 0;
  }

  uint64_t beats = 0;
  uint64_t wide = 0;  // beats of more than one LLR
  uint64_t first = 0;
  uint64_t last = 0;

 private:
  Sim& sim_;
  AxisLlrBus& bus_;
};

// A beat whose reserved tuser bits name a fault gets that fault in tkeep, and
// the bits are cleared before the design sees the beat. The source counts it
// as sent like any other beat.
class StreamTamper : public Agent {
 public:
  explicit StreamTamper(Sim& sim) : bus_(sim.dut().llr) { sim.add(this); }

  void drive() override {
    const uint32_t fault = bus_.tuser >> kFaultLsb;
    if (!bus_.tvalid || fault == kFaultNone) {
      return;
    }
    bus_.tuser &= (1u << kFaultLsb) - 1u;
    switch (fault) {
      case kFaultHole:
        bus_.tkeep &= ~2u;
        break;
      case kFaultStray:
        bus_.tkeep |= 1u << 31;
        break;
      case kFaultZero:
        bus_.tkeep = 0;
        break;
      default:
        bus_.tkeep = bus_.tkeep << 1;
        break;
    }
    altered++;
  }

  int altered = 0;

 private:
  AxisLlrBus& bus_;
};

// inline build: every beat carries one LLR, back to back, first interleaved
// at random over all 16 queues, then strictly in turn over two and three
// queues, so that beats of one job are two or three cycles apart
void test_in_one_llr_beats(TestBench& bench) {
  Env& env = bench.env;
  Rng& rng = bench.rng;
  env.start();
  for (int q = 0; q < kQueues; q++) {
    env.setup_queue(q, QueueSetup());
  }
  env.llr()->split_max = 1;
  env.llr()->gap = 0.0;
  env.stream_delay_max = 0;
  BeatWatch watch(env.sim());
  const uint32_t drops_before = env.read_reg(GDR_REG_DROP_COUNT);

  const std::vector<int> phase_queues = {kQueues, 2, 3};
  const std::vector<int> zcs = {16, 36, 64, 104};
  for (size_t phase = 0; phase < phase_queues.size(); phase++) {
    const int queues = phase_queues[phase];
    env.llr()->interleave = phase == 0;
    env.llr()->round_robin = phase != 0;
    watch.clear();

    // descriptors of every queue first, so the streams overlap from the first doorbell
    int llrs = 0;
    int blocks = 0;
    for (int q = 0; q < queues; q++) {
      for (int round = 0; round < 2; round++) {
        const bool two_blocks = round == 1 && q % 8 == 3;
        const int bg = (q + round) % 2 != 0 ? 2 : 1;
        const TransportBlock& tb =
            two_blocks ? bench.tb_for_zc(2, 208, 2) : bench.tb_for_zc(bg, rng.pick(zcs), 1);
        JobFields fields;
        fields.harq_proc = static_cast<int>(phase) * 2 + round;
        fields.iter_limit = rng.uniform(3, 10);
        const int qm = rng.pick(std::vector<int>{1, 2, 4, 6, 8});
        const Transmission tx = transmission(tb, 0.45 + 0.35 * rng.real(), qm, 0, 2.5 * qm + 4.0);
        for (int cb = 0; cb < tb.cb_count(); cb++) {
          const int id = env.submit(bench.make_job(q, tb, cb, tx, fields), false);
          llrs += env.job(id).desc.e;
          blocks++;
        }
      }
    }
    for (int q = 0; q < queues; q++) {
      env.doorbell(q);
    }
    env.wait_idle(4000000, "the jobs of " + std::to_string(queues) + " queues");

    const std::string name = std::to_string(queues) + " queues: ";
    std::printf("%s%d code blocks, %d one-LLR beats from cycle %llu to %llu\n", name.c_str(), blocks, llrs,
                static_cast<unsigned long long>(watch.first), static_cast<unsigned long long>(watch.last));
    require(bench, watch.beats == static_cast<uint64_t>(llrs),
            name + std::to_string(watch.beats) + " beats were taken for " + std::to_string(llrs) + " LLRs");
    require(bench, watch.wide == 0, name + std::to_string(watch.wide) + " beats carried more than one LLR");
    require(bench, watch.last - watch.first + 1 == watch.beats,
            name + "the stream went idle, " + std::to_string(watch.beats) + " beats in " +
                std::to_string(watch.last - watch.first + 1) + " cycles");
  }
  bench.finish();
  const uint32_t drops = env.read_reg(GDR_REG_DROP_COUNT) - drops_before;
  require(bench, drops == 0, std::to_string(drops) + " input beats were dropped");
  for (int q = 0; q < kQueues; q++) {
    require(bench, env.totals(q).ok == env.totals(q).completed,
            "a job of queue " + std::to_string(q) + " did not complete OK");
  }
  check_error_status(bench, std::vector<uint32_t>(kQueues, 0));
}

// inline build: rv0 and a retransmission of each process, each split into
// beats at random in its own way, combined in HARQ
void test_in_harq_short_beats(TestBench& bench) {
  Env& env = bench.env;
  Rng& rng = bench.rng;
  env.start();
  const int queues = 4;
  for (int q = 0; q < queues; q++) {
    env.setup_queue(q, QueueSetup());
  }
  env.llr()->interleave = true;

  int combined = 0;
  int rescued = 0;
  std::vector<char> ndis(static_cast<size_t>(queues * 16), 0);
  for (int round = 0; round < 2; round++) {
    struct Process {
      const TransportBlock* tb = nullptr;
      JobFields fields;
      std::vector<int> first;
      std::vector<int> retx;
    };
    std::vector<Process> processes(static_cast<size_t>(queues));

    // first transmissions at an SNR too low to decode alone
    for (int q = 0; q < queues; q++) {
      Process& process = processes[static_cast<size_t>(q)];
      const bool two_blocks = (q + round) % 3 == 0;
      const int zc = rng.pick(std::vector<int>{48, 96, 192});
      process.tb = two_blocks ? &bench.tb_for_zc(1, 384, 2) : &bench.tb_for_zc(q % 2 != 0 ? 2 : 1, zc, 1);
      process.fields.harq_proc = rng.uniform(0, 15);
      char& ndi = ndis[static_cast<size_t>(q * 16 + process.fields.harq_proc)];
      ndi = static_cast<char>(!ndi);
      process.fields.ndi = ndi != 0;
      process.fields.iter_limit = rng.uniform(6, 12);
      const int qm = rng.pick(std::vector<int>{2, 4, 6});
      const Transmission tx = transmission(*process.tb, 0.85, qm, 0, 2.0 * qm - 3.0);
      for (int cb = 0; cb < process.tb->cb_count(); cb++) {
        process.first.push_back(
            env.submit(streamless(bench.make_job(q, *process.tb, cb, tx, process.fields)), false));
      }
      env.doorbell(q);
      for (int id : process.first) {
        stream_job(env, id, random_split(rng, env.job(id).desc.e, kBeatLlrs));
      }
    }
    for (const Process& process : processes) {
      wait_jobs(bench, process.first);
    }

    // retransmissions with rv 2 or 3, a Qm and E of their own, and beats of 1 to 4 or of 25 to 32 LLRs
    for (int q = 0; q < queues; q++) {
      Process& process = processes[static_cast<size_t>(q)];
      const int qm = rng.pick(std::vector<int>{2, 4, 6, 8});
      const Transmission tx =
          transmission(*process.tb, 0.6 + 0.3 * rng.real(), qm, rng.chance(0.5) ? 2 : 3, 2.0 * qm + 1.0);
      for (int cb = 0; cb < process.tb->cb_count(); cb++) {
        process.retx.push_back(
            env.submit(streamless(bench.make_job(q, *process.tb, cb, tx, process.fields)), false));
      }
      env.doorbell(q);
      const bool short_beats = rng.chance(0.5);
      for (int id : process.retx) {
        const int e = env.job(id).desc.e;
        std::vector<int> beats;
        if (short_beats) {
          beats = random_split(rng, e, 4);
        } else {
          while (sum(beats) < e) {
            beats.push_back(std::min(e - sum(beats), rng.uniform(25, kBeatLlrs)));
          }
        }
        stream_job(env, id, beats, static_cast<uint64_t>(rng.uniform(0, 200)));
      }
    }
    for (const Process& process : processes) {
      wait_jobs(bench, process.retx);
      const Job& first = env.job(process.first.back());
      const Job& retx = env.job(process.retx.back());
      if (first.cpl.status == gdr::kStOk && first.cpl.harq_stored && !first.cpl.tb_crc_ok) {
        combined++;
        rescued += retx.cpl.status == gdr::kStOk && retx.cpl.tb_crc_ok ? 1 : 0;
      }
    }
  }
  bench.finish();
  std::printf("%d retransmissions combined with stored soft bits, %d of them decoded\n", combined, rescued);
  require(bench, combined >= 4, "only " + std::to_string(combined) +
                                    " retransmissions met stored soft bits of a failed first transmission");
}

// inline build: the last beat of a job meets a partial chain beat of 31, 0 or 1
// LLRs, before and after the first 32-LLR boundaries and the first page end
void test_in_chain_edges(TestBench& bench) {
  Env& env = bench.env;
  Rng& rng = bench.rng;
  env.start();
  const int queues = 4;
  for (int q = 0; q < queues; q++) {
    env.setup_queue(q, QueueSetup());
  }
  env.stream_delay_max = 0;
  const uint32_t drops_before = env.read_reg(GDR_REG_DROP_COUNT);

  struct Edge {
    int prefix = 0;
    int last = 0;
    int shape = 0;
  };
  std::vector<Edge> edges;
  for (int prefix : {31, 32, 33, 63, 64, 65, 2047, 2048, 2049}) {
    const int fill = prefix % kBeatLlrs;
    // the last beat fills the partial chain beat exactly, leaves it partial or overflows it
    const std::vector<int> lasts = fill == 1 ? std::vector<int>{2, 31, 32} : std::vector<int>{1, 30, 32};
    for (int last : lasts) {
      for (int shape = 0; shape < 5; shape++) {
        edges.push_back({prefix, last, shape});
      }
    }
  }

  const TransportBlock& small = bench.tb_for_zc(2, 8, 1);
  const TransportBlock& paged = bench.tb_for_zc(2, 64, 1);
  JobFields fields;
  fields.harq_en = false;
  fields.iter_limit = 6;
  auto edge_job = [&](const Edge& edge, int queue) {
    const int e = edge.prefix + edge.last;
    int qm = 8;
    while (e % qm != 0) {
      qm = qm > 4 ? qm - 2 : qm / 2;
    }
    const TransportBlock& tb = edge.prefix > 100 ? paged : small;
    Transmission tx = transmission(tb, 0.5, qm, 0, 100.0);
    tx.e = e;
    if (rng.chance(0.5)) {
      tx.snr_db = 3.0 * qm;
    }
    return streamless(bench.make_job(queue, tb, 0, tx, fields));
  };
  std::vector<int> checked;

  for (int pass = 0; pass < 2; pass++) {
    // the first pass streams job after job, the second interleaves their beats
    env.llr()->interleave = pass == 1;
    std::vector<int> ids;
    std::vector<std::vector<int>> splits;
    for (size_t i = 0; i < edges.size(); i++) {
      const Edge& edge = edges[i];
      ids.push_back(env.submit(edge_job(edge, static_cast<int>(i) % queues), false));
      std::vector<int> beats = shaped_split(rng, edge.prefix, edge.shape);
      beats.push_back(edge.last);
      splits.push_back(beats);

      // eight descriptors a batch, streamed back to back behind one doorbell per queue
      if (ids.size() % 8 == 0 || i + 1 == edges.size()) {
        for (int q = 0; q < queues; q++) {
          env.doorbell(q);
        }
        for (size_t j = ids.size() - (ids.size() % 8 == 0 ? 8 : ids.size() % 8); j < ids.size(); j++) {
          stream_job(env, ids[j], splits[j]);
        }
        wait_jobs(bench, ids);
      }
    }
    checked.insert(checked.end(), ids.begin(), ids.end());
  }

  // every prefix first, then all last beats back to back, each job's in its own cycle
  env.llr()->interleave = false;
  std::vector<int> held;
  std::vector<Edge> held_edges;
  for (int i = 0; i < 8 * queues; i++) {
    const Edge& edge = edges[static_cast<size_t>(rng.uniform(0, static_cast<int>(edges.size()) - 1))];
    held.push_back(env.submit(edge_job(edge, i % queues), false));
    held_edges.push_back(edge);
  }
  for (int q = 0; q < queues; q++) {
    env.doorbell(q);
  }
  const uint64_t start = env.sim().cycle();
  for (size_t i = 0; i < held.size(); i++) {
    const Job& job = env.job(held[i]);
    stream_piece(env, held[i], 0, shaped_split(rng, held_edges[i].prefix, held_edges[i].shape), false, start,
                 job_tuser(job));
  }
  for (size_t i = 0; i < held.size(); i++) {
    const Job& job = env.job(held[i]);
    stream_piece(env, held[i], static_cast<size_t>(held_edges[i].prefix), {held_edges[i].last}, true, start,
                 job_tuser(job));
  }
  wait_jobs(bench, held);
  checked.insert(checked.end(), held.begin(), held.end());

  bench.finish();
  for (int id : checked) {
    const Job& job = env.job(id);
    require(bench, job.cpl.status == gdr::kStOk,
            describe_job(job) + " completed with status " + std::to_string(job.cpl.status));
  }
  std::printf("%zu jobs with their last beat at a chain-beat edge\n", checked.size());
  const uint32_t drops = env.read_reg(GDR_REG_DROP_COUNT) - drops_before;
  require(bench, drops == 0, std::to_string(drops) + " input beats were dropped");
  check_error_status(bench, std::vector<uint32_t>(kQueues, 0));
}

// inline build: a queue at its pool share, with the same jobs sent in whole
// beats, in one-LLR beats and in random beats. A chain takes one page per 64
// chain beats of 32 LLRs however its LLRs arrive, so the same jobs overrun.
void test_in_pool_share_split(TestBench& bench) {
  Env& env = bench.env;
  Rng& rng = bench.rng;
  env.start();
  QueueSetup parked;
  parked.pool_share = 2;
  parked.enable = false;
  const std::vector<int> parked_queues = {2, 3, 4};
  for (int q : parked_queues) {
    env.setup_queue(q, parked);
  }
  env.setup_queue(5, QueueSetup());
  JobFields fields;
  fields.harq_en = false;

  // Queue 2: two pages, then a job without one. Queue 3: one page, a job
  // whose second page is refused at LLR 2,048, and a job without a page.
  // Queue 4: one page, then a job whose last beat of 2 LLRs overflows a
  // partial beat of 31 into a page that is refused.
  struct Planned {
    int queue;
    int e;
    int status;
    int last;  // fixed size of the last beat, or 0
  };
  const std::vector<Planned> plan = {
      {2, 2050, gdr::kStOk, 0},      {2, 64, gdr::kStErrPool, 0}, {3, 2048, gdr::kStOk, 0},
      {5, 900, gdr::kStOk, 0},       {3, 2100, gdr::kStErrPool, 0}, {3, 64, gdr::kStErrPool, 0},
      {4, 2048, gdr::kStOk, 0},      {4, 2049, gdr::kStErrPool, 2},
  };
  const TransportBlock& tb = bench.tb_for_zc(2, 64, 1);
  const char* modes[] = {"whole", "one-LLR", "random"};
  for (int mode = 0; mode < 3; mode++) {
    const uint32_t drops_before = env.read_reg(GDR_REG_DROP_COUNT);
    uint32_t want_drops = 0;
    std::vector<int> ids;
    for (const Planned& planned : plan) {
      Transmission tx = transmission(tb, 0.5, planned.e % 2 != 0 ? 1 : 2, 0, 8.0);
      tx.e = planned.e;
      Job job = streamless(bench.make_job(planned.queue, tb, 0, tx, fields));
      job.status_in = planned.status;
      ids.push_back(env.submit(job));
    }

    // one job at a time, so the pages are taken in the planned order
    std::vector<int> used(kQueues, 0);
    for (size_t i = 0; i < plan.size(); i++) {
      const Planned& planned = plan[i];
      const int prefix = planned.e - planned.last;
      std::vector<int> beats = mode == 0 ? shaped_split(rng, prefix, 0)
                               : mode == 1 ? shaped_split(rng, prefix, 2)
                                           : random_split(rng, prefix, kBeatLlrs);
      if (planned.last != 0) {
        beats.push_back(planned.last);
      }
      stream_job(env, ids[i], beats);
      wait_stream(env, std::string(modes[mode]) + " beats of " + describe_job(env.job(ids[i])));

      // the beat that carries LLR 2,048 n opens chain beat 64 n and needs page n
      const int share = env.queue_setup(planned.queue).pool_share;
      int& pages = used[static_cast<size_t>(planned.queue)];
      int arrived = 0;
      for (size_t beat = 0; beat < beats.size(); beat++) {
        const int page_start = (arrived + gdr::kPoolPageLlrs - 1) / gdr::kPoolPageLlrs * gdr::kPoolPageLlrs;
        const bool needs_page = page_start < arrived + beats[beat];
        if (needs_page && pages >= share) {
          want_drops += static_cast<uint32_t>(beats.size() - beat);
          break;
        }
        pages += needs_page ? 1 : 0;
        arrived += beats[beat];
      }
    }
    env.step(50);
    const uint32_t drops = env.read_reg(GDR_REG_DROP_COUNT) - drops_before;
    require(bench, drops == want_drops,
            std::string(modes[mode]) + " beats: DROP_COUNT grew by " + std::to_string(drops) + ", expected " +
                std::to_string(want_drops));

    for (int q : parked_queues) {
      env.set_enable(q, true);
    }
    wait_jobs(bench, ids);
    for (size_t i = 0; i < plan.size(); i++) {
      const Job& job = env.job(ids[i]);
      require(bench, job.cpl.status == plan[i].status,
              std::string(modes[mode]) + " beats: " + describe_job(job) + " completed with status " +
                  std::to_string(job.cpl.status) + ", expected " + std::to_string(plan[i].status));
    }
    std::vector<uint32_t> want(kQueues, 0);
    for (int q : parked_queues) {
      want[static_cast<size_t>(q)] = GDR_E_POOL_DROP;
    }
    check_error_status(bench, want);
    for (int q : parked_queues) {
      env.write_reg(GDR_REG_E_STATUS(static_cast<uint32_t>(q)), GDR_E_POOL_DROP);
      env.set_enable(q, false);
    }
    std::printf("%s beats: %u beats dropped\n", modes[mode], want_drops);
  }
  for (int q : parked_queues) {
    env.set_enable(q, true);
  }
  bench.finish();
  check_error_status(bench, std::vector<uint32_t>(kQueues, 0));
}

// inline build: jobs flushed or retired while a partial chain beat of theirs
// is held, their late beats, and the next job of each of their slots. Then
// flushes at random points of short-beat streams and a ring behind them, and
// a reset while partial beats are held.
void test_in_slot_reuse_partial(TestBench& bench) {
  Env& env = bench.env;
  Rng& rng = bench.rng;
  env.start();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  JobFields fields;
  fields.harq_en = false;
  const TransportBlock& medium = bench.tb_for_zc(2, 48, 1);
  const uint32_t drops_before = env.read_reg(GDR_REG_DROP_COUNT);
  uint32_t late_beats = 0;

  struct Held {
    int id = -1;
    int sent = 0;  // LLRs taken before the job ended
  };
  // a prefix of 32 n + fill LLRs, in short beats without tlast
  auto send_prefix = [&](Held& held, int fill, int largest) {
    const Job& job = env.job(held.id);
    std::vector<int> beats = random_split(rng, kBeatLlrs * rng.uniform(1, 4) + fill, largest);
    stream_piece(env, held.id, 0, beats, false, job.doorbell + 2, job_tuser(job));
    held.sent = sum(beats);
  };
  auto send_rest = [&](const Held& held, uint64_t start_at) {
    const Job& job = env.job(held.id);
    const std::vector<int> beats = random_split(rng, job.desc.e - held.sent, 12);
    stream_piece(env, held.id, static_cast<size_t>(held.sent), beats, true, start_at, job_tuser(job));
    late_beats += static_cast<uint32_t>(beats.size());
  };

  // queue 0: three jobs flushed with partial beats of 1, 17 and 31 LLRs
  std::vector<Held> flushed(3);
  const int fills[] = {1, 17, 31};
  const Transmission medium_tx = transmission(medium, 0.5, 2, 0, 6.0);
  for (size_t i = 0; i < flushed.size(); i++) {
    flushed[i].id = env.submit(streamless(bench.make_job(0, medium, 0, medium_tx, fields)));
    send_prefix(flushed[i], fills[i], i == 0 ? 1 : 9);
  }
  wait_stream(env, "the prefixes of queue 0");
  env.step(500);
  env.flush(0, 200000);
  for (const Held& held : flushed) {
    const Job& job = env.job(held.id);
    require(bench, job.cpl.status == gdr::kStFlushed,
            describe_job(job) + " flushed with " + std::to_string(held.sent) +
                " LLRs taken completed with status " + std::to_string(job.cpl.status));
    send_rest(held, env.sim().cycle());
  }
  wait_stream(env, "the late beats of queue 0");

  // queue 1: a long decode holds the completions of two malformed jobs behind
  // it, so their slots stay posted while their late beats arrive
  JobFields slow = fields;
  slow.et_en = false;
  slow.iter_limit = 31;
  const TransportBlock& large = bench.tb_for_zc(1, 384, 1);
  const Transmission large_tx = transmission(large, 1.0 / 3.0, 2, 0, 4.0);
  const int head = env.submit(streamless(bench.make_job(1, large, 0, large_tx, slow)), false);
  std::vector<Held> retired(2);
  for (size_t i = 0; i < retired.size(); i++) {
    Job job = streamless(bench.make_job(1, medium, 0, medium_tx, fields));
    job.desc.iter_limit = 0;
    retired[i].id = env.submit(job, false);
  }
  env.doorbell(1);
  send_prefix(retired[0], 5, 3);
  send_prefix(retired[1], 30, 1);
  stream_job(env, head, shaped_split(rng, env.job(head).desc.e, 0));
  wait_stream(env, "the prefixes and the long job of queue 1");
  env.step(2000);
  for (const Held& held : retired) {
    send_rest(held, env.sim().cycle());
  }
  wait_stream(env, "the late beats of queue 1");
  require(bench, !env.job(head).done,
          "the long decode ended before the late beats of the retired jobs arrived");
  wait_jobs(bench, {head, retired[0].id, retired[1].id});
  for (const Held& held : retired) {
    const Job& job = env.job(held.id);
    require(bench, job.cpl.status == gdr::kStErrIter,
            "malformed " + describe_job(job) + " completed with status " + std::to_string(job.cpl.status));
  }

  // a full ring on both queues reuses every slot with the next generation,
  // in short beats, with old-generation beats of the flushed jobs among them
  env.llr()->interleave = true;
  std::vector<int> reused;
  for (int i = 0; i < kInlineRing; i++) {
    for (int q = 0; q < 2; q++) {
      const TransportBlock& tb = bench.tb_for_zc(q == 0 ? 2 : 1, rng.pick(std::vector<int>{16, 48}), 1);
      const Transmission tx = transmission(tb, 0.5, 2, 0, 6.0);
      const int id = env.submit(streamless(bench.make_job(q, tb, 0, tx, fields)));
      const int largest = rng.pick(std::vector<int>{1, 3, 16, kBeatLlrs});
      std::vector<int> beats = random_split(rng, env.job(id).desc.e, largest);
      stream_job(env, id, beats);
      reused.push_back(id);
      const Job& job = env.job(id);
      for (const Held& held : flushed) {
        const Job& old = env.job(held.id);
        if (q == 0 && old.ring_index % kInlineRing == job.ring_index % kInlineRing) {
          for (int k = 0; k < 3; k++) {
            stream_decoy(env, rng, job_tuser(old), rng.uniform(1, 20), k == 2, job.doorbell + 4 + 8 * k);
            late_beats++;
          }
        }
      }
    }
    if (i % 8 == 7) {
      wait_jobs(bench, reused);
    }
  }
  bench.finish();
  for (int id : reused) {
    require(bench, env.job(id).cpl.status == gdr::kStOk,
            describe_job(env.job(id)) + " completed with status " + std::to_string(env.job(id).cpl.status));
  }
  const uint32_t drops = env.read_reg(GDR_REG_DROP_COUNT) - drops_before;
  require(bench, drops == late_beats, "DROP_COUNT grew by " + std::to_string(drops) + ", " +
                                          std::to_string(late_beats) + " late beats were sent");
  std::vector<uint32_t> want(kQueues, 0);
  want[1] = GDR_E_POOL_DROP;
  check_error_status(bench, want);

  // queue 2: flushes at random points of short-beat streams, where the ingress
  // or the pool may drop the beats in flight, then a full ring with no drop
  env.setup_queue(2, QueueSetup());
  for (int trial = 0; trial < 3; trial++) {
    std::vector<int> ids;
    int llrs = 0;
    for (int i = 0; i < 6; i++) {
      const int zc = rng.pick(std::vector<int>{16, 64, 128});
      const TransportBlock& tb = bench.tb_for_zc(i % 2 != 0 ? 2 : 1, zc, 1);
      const Transmission tx = transmission(tb, 0.5, 2, 0, 6.0);
      ids.push_back(env.submit(streamless(bench.make_job(2, tb, 0, tx, fields)), false));
      llrs += env.job(ids.back()).desc.e;
    }
    env.doorbell(2);
    for (int id : ids) {
      stream_job(env, id, random_split(rng, env.job(id).desc.e, rng.pick(std::vector<int>{1, 5, kBeatLlrs})));
    }
    env.step(static_cast<uint64_t>(rng.uniform(20, llrs / 4)));
    env.flush(2, 400000);
    const uint32_t status = env.read_reg(GDR_REG_E_STATUS(2));
    require(bench, (status & ~GDR_E_POOL_DROP) == 0,
            "E_STATUS of queue 2 reads " + hex(status) + " after a flush in mid-stream");
    env.write_reg(GDR_REG_E_STATUS(2), status);
  }
  const uint32_t ring_drops_before = env.read_reg(GDR_REG_DROP_COUNT);
  std::vector<int> ring;
  for (int i = 0; i < kInlineRing; i++) {
    const TransportBlock& tb = bench.tb_for_zc(i % 2 != 0 ? 2 : 1, rng.pick(std::vector<int>{16, 48}), 1);
    const Transmission tx = transmission(tb, 0.5, 2, 0, 6.0);
    const int id = env.submit(streamless(bench.make_job(2, tb, 0, tx, fields)));
    stream_job(env, id, random_split(rng, env.job(id).desc.e, rng.pick(std::vector<int>{1, 7})));
    ring.push_back(id);
  }
  bench.finish();
  for (int id : ring) {
    require(bench, env.job(id).cpl.status == gdr::kStOk,
            describe_job(env.job(id)) + " completed with status " + std::to_string(env.job(id).cpl.status));
  }
  const uint32_t ring_drops = env.read_reg(GDR_REG_DROP_COUNT) - ring_drops_before;
  require(bench, ring_drops == 0,
          std::to_string(ring_drops) + " beats of the ring after the flushes were dropped");
  check_error_status(bench, want);

  // queues 3 and 4: a reset while eight slots of each hold a partial beat,
  // then the same slots again, half of them with the same generation
  for (int q = 3; q <= 4; q++) {
    env.setup_queue(q, QueueSetup());
    for (int i = 0; i < 8; i++) {
      Held held;
      held.id = env.submit(streamless(bench.make_job(q, medium, 0, medium_tx, fields)));
      send_prefix(held, rng.uniform(1, kBeatLlrs - 1), rng.pick(std::vector<int>{1, 6, kBeatLlrs}));
    }
  }
  wait_stream(env, "the prefixes ahead of the reset");
  env.reset_in_traffic(8);
  env.identify();
  const uint32_t reset_drops_before = env.read_reg(GDR_REG_DROP_COUNT);
  std::vector<int> after_reset;
  for (int q = 3; q <= 4; q++) {
    env.setup_queue(q, QueueSetup());
    for (int i = 0; i < 8; i++) {
      Job job = streamless(bench.make_job(q, medium, 0, medium_tx, fields));
      job.generation = i % 2 != 0 ? 0x80 : -1;
      const int id = env.submit(job);
      stream_job(env, id, random_split(rng, env.job(id).desc.e, rng.pick(std::vector<int>{1, 6, kBeatLlrs})));
      after_reset.push_back(id);
    }
  }
  bench.finish();
  for (int id : after_reset) {
    require(bench, env.job(id).cpl.status == gdr::kStOk,
            describe_job(env.job(id)) + " after the reset completed with status " +
                std::to_string(env.job(id).cpl.status));
  }
  const uint32_t reset_drops = env.read_reg(GDR_REG_DROP_COUNT) - reset_drops_before;
  require(bench, reset_drops == 0, std::to_string(reset_drops) + " beats were dropped after the reset");
  check_error_status(bench, std::vector<uint32_t>(kQueues, 0));
}

// inline build: beats with a bad tkeep, another generation or a slot not
// posted, some with tlast, ahead of and among the short beats of jobs on four
// queues
void test_in_dropped_beats(TestBench& bench) {
  Env& env = bench.env;
  Rng& rng = bench.rng;
  env.start();
  const int queues = 4;
  for (int q = 0; q < queues; q++) {
    env.setup_queue(q, QueueSetup());
  }
  env.llr()->round_robin = true;
  StreamTamper tamper(env.sim());
  JobFields fields;
  fields.harq_en = false;
  const uint32_t drops_before = env.read_reg(GDR_REG_DROP_COUNT);
  int decoys = 0;
  int tampered = 0;

  for (int round = 0; round < 6; round++) {
    std::vector<int> ids;
    for (int q = 0; q < queues; q++) {
      const int zc = rng.pick(std::vector<int>{24, 64, 128});
      const TransportBlock& tb = bench.tb_for_zc(q % 2 != 0 ? 2 : 1, zc, 1);
      const int qm = rng.pick(std::vector<int>{2, 4, 8});
      const Transmission tx = transmission(tb, 0.4 + 0.4 * rng.real(), qm, 0, 3.0 * qm);
      ids.push_back(env.submit(streamless(bench.make_job(q, tb, 0, tx, fields))));
    }
    for (int id : ids) {
      const Job& job = env.job(id);
      const uint32_t tuser = job_tuser(job);
      const std::vector<int> beats = random_split(rng, job.desc.e, rng.pick(std::vector<int>{4, kBeatLlrs}));

      // the job in pieces, with decoys at four to six beat boundaries or ahead of its first beat
      std::vector<size_t> cuts;
      const int count = rng.uniform(4, 6);
      for (int c = 0; c < count; c++) {
        cuts.push_back(static_cast<size_t>(rng.uniform(0, static_cast<int>(beats.size()) - 1)));
      }
      std::sort(cuts.begin(), cuts.end());
      cuts.push_back(beats.size());
      size_t beat = 0;
      size_t first = 0;
      const uint64_t start = job.doorbell + 2;
      for (size_t cut : cuts) {
        const std::vector<int> piece(beats.begin() + static_cast<long>(beat),
                                     beats.begin() + static_cast<long>(cut));
        if (!piece.empty()) {
          stream_piece(env, id, first, piece, cut == beats.size(), start, tuser);
          first += static_cast<size_t>(sum(piece));
          beat = cut;
        }
        if (cut == beats.size()) {
          break;
        }
        // a slot not posted, the next generation, or a tkeep fault
        const int kind = rng.uniform(0, 5);
        const bool last = rng.chance(0.5);
        const int slot = job.ring_index % kInlineRing;
        if (kind == 0) {
          const int idle_slot = (slot + kInlineRing / 2) % kInlineRing;
          const uint32_t idle = llr_tuser(job.queue, idle_slot, job.desc.generation);
          stream_decoy(env, rng, idle, rng.uniform(1, kBeatLlrs), last, start);
        } else if (kind == 1) {
          const uint32_t other = llr_tuser(job.queue, slot, (job.desc.generation + 1) & 0xff);
          stream_decoy(env, rng, other, rng.uniform(1, kBeatLlrs), last, start);
        } else {
          const uint32_t fault = static_cast<uint32_t>(kind - 1);
          const int llrs = fault == kFaultHole ? rng.uniform(3, kBeatLlrs) : rng.uniform(1, kBeatLlrs - 2);
          stream_decoy(env, rng, tuser | (fault << kFaultLsb), llrs, last, start);
          tampered++;
        }
        decoys++;
      }
    }
    wait_jobs(bench, ids);
    for (int id : ids) {
      require(bench, env.job(id).cpl.status == gdr::kStOk,
              describe_job(env.job(id)) + " completed with status " + std::to_string(env.job(id).cpl.status));
    }
  }
  bench.finish();
  std::printf("%d beats dropped among the jobs' beats, %d of them with a bad tkeep\n", decoys, tampered);
  require(bench, tamper.altered == tampered,
          "tkeep was altered on " + std::to_string(tamper.altered) + " beats, " + std::to_string(tampered) +
              " were marked");
  const uint32_t drops = env.read_reg(GDR_REG_DROP_COUNT) - drops_before;
  require(bench, drops == static_cast<uint32_t>(decoys),
          "DROP_COUNT grew by " + std::to_string(drops) + " for " + std::to_string(decoys) +
              " beats to be dropped");
  check_error_status(bench, std::vector<uint32_t>(kQueues, 0));
}

}  // namespace

std::vector<TestCase> stream_edge_tests() {
  return {
      {"in_one_llr_beats", "one LLR a beat on all 16 queues, interleaved and back to back", false, true,
       test_in_one_llr_beats},
      {"in_harq_short_beats", "rv0 and a retransmission combined, each split into beats its own way", false,
       true, test_in_harq_short_beats},
      {"in_chain_edges", "last beats filling or overflowing a partial chain beat at 32-LLR and page edges",
       false, true, test_in_chain_edges},
      {"in_pool_share_split", "a pool share overrun with whole, one-LLR and random beats", false, true,
       test_in_pool_share_split},
      {"in_slot_reuse_partial", "slots reused after a flush, retirement or reset with a partial beat held",
       false, true, test_in_slot_reuse_partial},
      {"in_dropped_beats", "beats with a bad tkeep, another generation or no posted slot among short beats",
       false, true, test_in_dropped_beats},
  };
}

}  // namespace gdr_tb
