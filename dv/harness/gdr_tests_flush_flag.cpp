#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "gdr_probes.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

constexpr uint32_t kTraceWbBeat = 1u << 11;
constexpr uint32_t kTraceWbLast = 1u << 12;
constexpr uint32_t kTraceHarqWrite = 1u << 15;
constexpr int kActNone = 0;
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

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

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
  bool kept = false;
  int writes = 0;
  uint64_t last_write = 0;
};

// A write-back group is kept when it is not the single empty beat, its action
// is not NONE and flush_active of its queue is low at its first beat. Each
// beat of a kept group owes one word, and the write port passes the words in
// beat order, so a word pays the oldest beat owed even when a later group has
// already begun.
class WriteWatch : public Agent {
 public:
  explicit WriteWatch(Sim& sim) : sim_(sim) { sim.add(this); }

  void sample() override {
    if (sim_.in_reset()) {
      return;
    }
    const uint64_t cycle = sim_.cycle();
    const Dut& dut = sim_.dut();
    const CoreProbes& probes = dut.probes;
    if (probes.harq_rsp) {
      jobs_[probes.harq_jid].reserved = cycle;
      jobs_[probes.harq_jid].action = probes.harq_act;
    }
    if (probes.trace & kTraceWbBeat) {
      const uint32_t jid = probes.trace_wb_jid;
      JobTrace& job = jobs_[jid];
      const bool last = (probes.trace & kTraceWbLast) != 0;
      if (!in_group_) {
        if (job.action < 0) {
          sim_.fail("write-back beat of job " + hex(jid) + " before its reservation");
        }
        const bool flushing = ((probes.flush_active >> (jid >> 5)) & 1u) != 0;
        keep_ = !last && job.action != kActNone && !flushing;

        // flush_active stays high until the queue's jobs complete, so it was
        // also low when the front end started this write-back
        if (last && job.action > kActNone && !flushing) {
          sim_.fail("job " + hex(jid) + " sent an empty write-back while its queue was not flushing");
        }
        job.first_beat = cycle;
        job.kept = keep_;
      }
      in_group_ = !last;
      job.beats++;
      job.last_beat = cycle;
      if (keep_) {
        owed_.push_back(jid);
      }
    }
    if (probes.trace & kTraceHarqWrite) {
      if (owed_.empty()) {
        sim_.fail("HARQ write word that no kept write-back beat owes");
      } else {
        JobTrace& job = jobs_[owed_.front()];
        job.writes++;
        job.last_write = cycle;
        owed_.pop_front();
      }
    }
    for (int e = 0; e < 2; e++) {
      if (probes.start[e]) {
        jobs_[probes.start_jid[e]].start = cycle;
      }
      if (probes.done[e]) {
        jobs_[probes.done_jid[e]].done = cycle;
      }
    }
    if (dut.m0.awvalid && dut.m0.awready) {
      writes_.push_back(std::make_pair(dut.m0.awaddr, cycle));
    }
    if (dut.out.tvalid && dut.out.tready) {
      const uint32_t tag = static_cast<uint32_t>(dut.out.tuser);
      if (beats_.find(tag) == beats_.end()) {
        beats_[tag] = cycle;
      }
    }
    const bool flushing = (probes.flush_active & 1u) != 0;
    if (flushing && !flushing_) {
      flush_cycle = cycle;
    }
    flushing_ = flushing;
  }

  // every kept beat written, no group open
  void settled(const std::string& when) {
    if (in_group_ || !owed_.empty()) {
      sim_.fail(std::to_string(owed_.size()) + " write-back words never reached the HARQ write port " + when +
                (owed_.empty() ? "" : ", the first of job " + hex(owed_.front())) +
                (in_group_ ? ", a write-back group left open" : ""));
    }
  }

  void clear() {
    jobs_.clear();
    writes_.clear();
    beats_.clear();
    flush_cycle = 0;
  }

  const JobTrace& job(uint32_t jid) { return jobs_[jid]; }

  // first output transfer of a job, zero when none was seen
  uint64_t first_output(const Job& job) const {
    const auto beat = beats_.find(job.desc.tag);
    if (beat != beats_.end()) {
      return beat->second;
    }
    const uint64_t size = (static_cast<uint64_t>(std::max(job.desc.tbs, 8)) / 8 + 31) / 32 * 32;
    for (const std::pair<uint64_t, uint64_t>& write : writes_) {
      if (job.desc.out_addr != 0 && write.first >= job.desc.out_addr && write.first < job.desc.out_addr + size) {
        return write.second;
      }
    }
    return 0;
  }

  uint64_t flush_cycle = 0;

 private:
  Sim& sim_;
  std::map<uint32_t, JobTrace> jobs_;
  std::deque<uint32_t> owed_;
  bool in_group_ = false;
  bool keep_ = false;
  std::vector<std::pair<uint64_t, uint64_t>> writes_;
  std::map<uint32_t, uint64_t> beats_;
  bool flushing_ = false;
};

enum Stage { kNotDispatched, kWbAfterFlush, kWbInProgress, kWbDone, kDecoding, kDecoded, kStages };

const char* const kStageNames[kStages] = {
    "not dispatched",     "write-back after the flush", "write-back in progress",
    "write-back done, waiting for its engine", "decoding", "decoded"};

// a dispatch reserves first, and one answered after the flush still runs
Stage stage_at(const JobTrace& job, uint64_t flush) {
  if (job.reserved == 0) {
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
// reservation and before its write-back. The short ones run four iterations
// because the fourth takes the spare bank of the second engine only while it
// would start there no later than behind the third, and a slow LLR load can
// leave the long decodes more than two iterations apart.
void flush_round(TestBench& bench, WriteWatch& watch, const std::vector<const TransportBlock*>& tbs,
                 FlushPoint point) {
  Env& env = bench.env;
  watch.clear();
  JobFields fields;
  fields.et_en = false;
  std::vector<int> ids;
  for (int k = 0; k < kStageJobs; k++) {
    fields.harq_proc = k + 1;
    fields.iter_limit = k < 2 ? 31 : 4;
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

  watch.settled("after the flush");

  // The status is decided at release, and a queue's jobs are released in
  // order, so the jobs released before the flush took effect lead and the
  // rest report FLUSHED. A job can be released only after its decode and its
  // HARQ write-back have ended, and a FLUSHED job writes no output.
  int seen[kStages] = {};
  int first_flushed = -1;
  for (int id : ids) {
    const Job& job = env.job(id);
    const std::string name = "job " + std::to_string(id);
    const JobTrace& trace = watch.job(jid_of(job));
    const Stage stage = stage_at(trace, flushed_at);
    const uint64_t output = watch.first_output(job);
    const bool flushed = job.cpl.status == gdr::kStFlushed;
    std::printf("%s: %s at the flush (cycle %llu), reserved %llu, decoded %llu to %llu, %d write-back beats "
                "%llu to %llu, %d words written, output %llu, completed %llu %s, HARQ-stored %d\n",
                name.c_str(), kStageNames[stage], ull(flushed_at), ull(trace.reserved), ull(trace.start),
                ull(trace.done), trace.beats, ull(trace.first_beat), ull(trace.last_beat), trace.writes, ull(output),
                ull(job.completed), flushed ? "FLUSHED" : ("status " + std::to_string(job.cpl.status)).c_str(),
                job.cpl.harq_stored ? 1 : 0);
    require(bench, job.done && job.cpl.tag == job.desc.tag, name + " of the flushed queue did not complete");
    if (trace.reserved == 0) {
      require(bench, trace.start == 0 && trace.beats == 0 && job.cpl.iterations == 0 && !job.cpl.harq_stored,
              name + " had no HARQ reservation, but it decoded, wrote back or reports iterations or HARQ-stored");
    }
    if (flushed) {
      seen[stage]++;
      if (first_flushed < 0) {
        first_flushed = id;
      }
      require(bench, output == 0, name + " completed FLUSHED after writing output at cycle " + std::to_string(output));
      require(bench, job.completed > flushed_at, name + " completed FLUSHED before the flush took effect");
    } else {
      require(bench, job.cpl.status == gdr::kStOk, name + " of the flushed queue completed with status " +
                                                         std::to_string(job.cpl.status));
      require(bench, first_flushed < 0,
              name + " completed OK after job " + std::to_string(first_flushed) + " of its queue completed FLUSHED");
      require(bench, trace.done != 0 && trace.done < flushed_at,
              name + " completed with its own status, but its decode had not ended when the flush took effect");
      require(bench, trace.beats > 0 && trace.last_beat < flushed_at && (!trace.kept || trace.last_write < flushed_at),
              name + " completed with its own status, but its HARQ write-back had not ended when the flush took "
                     "effect");
      require(bench, output != 0, name + " completed with its own status and wrote no output");
    }

    // kept groups were written in full, so the flag follows the rule alone
    require(bench, job.cpl.harq_stored == trace.kept,
            name + " reports HARQ-stored " + std::to_string(job.cpl.harq_stored ? 1 : 0) + " after a write-back of " +
                std::to_string(trace.beats) + " beats that was " + (trace.kept ? "kept" : "discarded") + ", " +
                std::to_string(trace.writes) + " words written");
  }

  // the stages of flushed jobs that the round was built to catch
  const Stage wanted = point == FlushPoint::kDuringWriteBack ? kWbInProgress : kWbAfterFlush;
  for (Stage stage : {kNotDispatched, kDecoding, wanted}) {
    require(bench, seen[stage] > 0,
            std::string("no FLUSHED job was at the stage '") + kStageNames[stage] + "' at the flush");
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
  watch.settled("after the retransmissions");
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
