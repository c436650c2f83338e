#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "gdr_probes.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

constexpr uint32_t kTraceWbBeat = 1u << 11;
constexpr uint32_t kTraceHarqWrite = 1u << 15;
constexpr int kActAppend = 2;
constexpr int kStageJobs = 6;

void require(TestBench& bench, bool condition, const std::string& what) {
  if (!condition) {
    bench.env.sim().fail(what);
  }
}

Transmission tx_at(const TransportBlock& tb, double rate, int rv, double snr_db) {
  Transmission tx;
  tx.rv = rv;
  tx.qm = 2;
  tx.e = e_for_rate(tb, rate, 2);
  tx.snr_db = snr_db;
  return tx;
}

uint32_t jid_of(const Job& job) {
  return static_cast<uint32_t>(job.queue * 32 + job.ring_index % 32);
}

// what the core did for one job, in cycles of the simulation
struct JobTrace {
  uint64_t reserved = 0;
  int action = -1;
  uint64_t start = 0;
  uint64_t done = 0;
  uint64_t first_beat = 0;
  uint64_t last_beat = 0;
  int beats = 0;
  int writes = 0;
};

// Write-back beats and HARQ write words of every job, and the cycle in which
// the flush of queue 0 took effect. The write port holds one word and takes
// write-back beats in order, so each word written belongs to the job of the
// latest beat taken in an earlier cycle. A stalled word overtaken by the beat
// of another job shows as a partial write-back of both.
class WriteWatch : public Agent {
 public:
  explicit WriteWatch(Sim& sim) : sim_(sim) { sim.add(this); }

  void sample() override {
    if (sim_.in_reset()) {
      return;
    }
    const uint64_t cycle = sim_.cycle();
    const CoreProbes& probes = sim_.dut().probes;
    if (probes.trace & kTraceHarqWrite) {
      if (last_jid_ < 0) {
        sim_.fail("HARQ write word before any write-back beat");
      } else {
        jobs_[static_cast<uint32_t>(last_jid_)].writes++;
      }
    }
    if (probes.trace & kTraceWbBeat) {
      JobTrace& job = jobs_[probes.trace_wb_jid];
      if (job.beats == 0) {
        job.first_beat = cycle;
      }
      job.beats++;
      job.last_beat = cycle;
      last_jid_ = static_cast<int>(probes.trace_wb_jid);
    }
    if (probes.harq_rsp) {
      jobs_[probes.harq_jid].reserved = cycle;
      jobs_[probes.harq_jid].action = probes.harq_act;
    }
    for (int e = 0; e < 2; e++) {
      if (probes.start[e]) {
        jobs_[probes.start_jid[e]].start = cycle;
      }
      if (probes.done[e]) {
        jobs_[probes.done_jid[e]].done = cycle;
      }
    }
    const bool flushing = (probes.flush_active & 1u) != 0;
    if (flushing && !flushing_) {
      flush_cycle = cycle;
    }
    flushing_ = flushing;
  }

  void clear() {
    jobs_.clear();
    flush_cycle = 0;
  }

  const JobTrace& job(uint32_t jid) { return jobs_[jid]; }

  uint64_t flush_cycle = 0;

 private:
  Sim& sim_;
  std::map<uint32_t, JobTrace> jobs_;
  int last_jid_ = -1;
  bool flushing_ = false;
};

enum Stage { kNotDispatched, kWbAfterFlush, kWbInProgress, kWbDone, kDecoding, kDecoded, kStages };

const char* const kStageNames[kStages] = {
    "not dispatched",     "write-back after the flush", "write-back in progress",
    "write-back done, waiting for its engine", "decoding", "decoded"};

Stage stage_at(const JobTrace& job, uint64_t flush) {
  if (job.beats == 0 && job.start == 0) {
    return kNotDispatched;
  }
  if (job.beats == 0 || job.first_beat >= flush) {
    return kWbAfterFlush;
  }
  if (job.last_beat >= flush) {
    return kWbInProgress;
  }
  if (job.start == 0 || job.start >= flush) {
    return kWbDone;
  }
  return (job.done == 0 || job.done >= flush) ? kDecoding : kDecoded;
}

enum class FlushPoint { kDuringWriteBack, kBeforeWriteBack };

// Six retransmissions that combine with processes 1 to 6 of queue 0: two long
// decodes, one per engine, two short ones in the spare banks and two that
// wait. The flush lands while the fourth writes back, or after its
// reservation and before its write-back.
void flush_round(TestBench& bench, WriteWatch& watch, const std::vector<const TransportBlock*>& tbs,
                 FlushPoint point) {
  Env& env = bench.env;
  watch.clear();
  JobFields fields;
  fields.et_en = false;
  std::vector<int> ids;
  for (int k = 0; k < kStageJobs; k++) {
    fields.harq_proc = k + 1;
    fields.iter_limit = k < 2 ? 31 : 2;
    const TransportBlock& tb = *tbs[static_cast<size_t>(k)];
    ids.push_back(bench.post_tb(0, tb, tx_at(tb, 0.5, 2, -4.0), fields).front());
  }
  const uint32_t fourth = jid_of(env.job(ids[3]));
  if (point == FlushPoint::kDuringWriteBack) {
    env.sim().wait_until([&] { return watch.job(fourth).beats > 0; }, 400000,
                         "the write-back of the fourth retransmission");
  } else {
    env.sim().wait_until([&] { return watch.job(fourth).reserved != 0; }, 400000,
                         "the reservation of the fourth retransmission");
  }
  env.flush(0, 2000000);
  const uint64_t flushed_at = watch.flush_cycle;
  require(bench, flushed_at != 0, "flush_active of queue 0 never rose");

  // the flag is set exactly when the job's words reached the HARQ write port,
  // all of them, from a write-back that began before the flush
  int seen[kStages] = {};
  for (int id : ids) {
    const Job& job = env.job(id);
    const std::string name = "job " + std::to_string(id);
    require(bench, job.done && job.cpl.tag == job.desc.tag && job.cpl.status == gdr::kStFlushed,
            name + " of the flushed queue did not complete FLUSHED");
    const JobTrace& trace = watch.job(jid_of(job));
    const Stage stage = stage_at(trace, flushed_at);
    seen[stage]++;
    std::printf("%s at the flush: %s, %d write-back beats, %d words written, HARQ-stored %d\n",
                name.c_str(), kStageNames[stage], trace.beats, trace.writes, job.cpl.harq_stored ? 1 : 0);
    require(bench, trace.writes == 0 || trace.writes == trace.beats,
            name + " wrote " + std::to_string(trace.writes) + " of its " + std::to_string(trace.beats) +
                " write-back words");
    require(bench, trace.writes == 0 || trace.first_beat < flushed_at,
            name + " wrote HARQ words from a write-back that began after the flush");
    require(bench, job.cpl.harq_stored == (trace.writes > 0),
            name + " reports HARQ-stored " + std::to_string(job.cpl.harq_stored ? 1 : 0) + " after writing " +
                std::to_string(trace.writes) + " words");
  }

  // the stages the round was built to catch
  const Stage wanted = point == FlushPoint::kDuringWriteBack ? kWbInProgress : kWbAfterFlush;
  for (Stage stage : {kNotDispatched, kDecoding, wanted}) {
    require(bench, seen[stage] > 0,
            std::string("no job was at the stage '") + kStageNames[stage] + "' at the flush");
  }
}

// Retransmissions after the flush find their processes empty: each starts a
// new chain, and the model decodes it without stored soft bits.
void after_flush(TestBench& bench, WriteWatch& watch, const std::vector<const TransportBlock*>& tbs,
                 const Transmission& base, const JobFields& fields) {
  Env& env = bench.env;
  watch.clear();
  JobFields again = fields;
  std::vector<int> ids;
  for (int k = 0; k < kStageJobs; k++) {
    again.harq_proc = k + 1;
    const TransportBlock& tb = *tbs[static_cast<size_t>(k)];
    Transmission tx = base;
    tx.e = e_for_rate(tb, 0.5, base.qm);
    ids.push_back(bench.post_tb(0, tb, tx, again).front());
  }
  env.wait_idle(2000000, "the retransmissions after the flush");
  for (int id : ids) {
    const Job& job = env.job(id);
    const int action = watch.job(jid_of(job)).action;
    require(bench, job.cpl.status == gdr::kStOk && action == kActAppend && job.cpl.harq_stored,
            "job " + std::to_string(id) + " after the flush was given HARQ action " + std::to_string(action) +
                ", status " + std::to_string(job.cpl.status) + ", HARQ-stored " +
                std::to_string(job.cpl.harq_stored ? 1 : 0) + "; expected a new chain stored");
  }
}

void test_flush_flag(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  WriteWatch watch(env.sim());
  std::vector<const TransportBlock*> tbs;
  for (int k = 0; k < kStageJobs; k++) {
    tbs.push_back(&bench.tb_for_zc(1, 384, 1));
  }
  const int cb_pages =
      gdr::geometry_of(bench.make_job(0, *tbs[0], 0, tx_at(*tbs[0], 0.5, 0, 0.0), JobFields()).desc).pages();
  QueueSetup setup;
  setup.harq_quota = 8 * cb_pages;
  setup.pool_share = 128;
  env.setup_queue(0, setup);

  // first transmissions that fail their CRC leave soft bits in processes 1 to 6
  JobFields store;
  store.et_en = false;
  store.iter_limit = 2;
  std::vector<int> first;
  for (int k = 0; k < kStageJobs; k++) {
    store.harq_proc = k + 1;
    const TransportBlock& tb = *tbs[static_cast<size_t>(k)];
    first.push_back(bench.post_tb(0, tb, tx_at(tb, 1.0 / 3.0, 0, -4.0), store).front());
  }
  env.wait_idle(2000000, "the first transmissions");
  for (int id : first) {
    require(bench, env.job(id).cpl.harq_stored && !env.job(id).cpl.tb_crc_ok,
            "a first transmission meant to leave its soft bits stored did not");
  }

  flush_round(bench, watch, tbs, FlushPoint::kDuringWriteBack);
  // failing again, so the next round has soft bits to combine with
  Transmission weak;
  weak.rv = 3;
  weak.qm = 2;
  weak.snr_db = -4.0;
  after_flush(bench, watch, tbs, weak, store);

  flush_round(bench, watch, tbs, FlushPoint::kBeforeWriteBack);
  // decodable alone, with early termination, so soft bits combined from
  // before the flush would also change the iteration count against the model
  Transmission clean;
  clean.rv = 0;
  clean.qm = 2;
  clean.snr_db = 3.0;
  JobFields decode;
  decode.iter_limit = 20;
  after_flush(bench, watch, tbs, clean, decode);
  bench.finish();
}

}  // namespace

std::vector<TestCase> flush_flag_tests() {
  return {
      {"flush_flag", "the HARQ-stored flag of flushed jobs at each stage, and no combining after the flush",
       true, true, test_flush_flag},
  };
}

}  // namespace gdr_tb
