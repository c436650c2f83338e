#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "gdr_probes.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

constexpr uint32_t kTraceHarqReq = 1u << 1;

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

void wait_all(TestBench& bench, const std::vector<int>& ids, uint64_t timeout) {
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

// HARQ reservations of the core, from the first cycle a request is presented to its answer, and
// the flush_active level of one queue
class ReservationWatch : public Agent {
 public:
  struct Reservation {
    uint32_t jid = 0;
    uint64_t presented = 0;
    uint64_t answered = 0;
  };

  ReservationWatch(Sim& sim, int flush_queue) : sim_(sim), flush_queue_(flush_queue) { sim.add(this); }

  void sample() override {
    if (sim_.in_reset()) {
      open_ = false;
      return;
    }
    const CoreProbes& probes = sim_.dut().probes;
    const bool flushing = (probes.flush_active >> flush_queue_) & 1u;
    if (flushing && !flushing_) {
      flush_rise = sim_.cycle();
    }
    if (!flushing && flushing_) {
      flush_fall = sim_.cycle();
    }
    flushing_ = flushing;
    for (int e = 0; e < 2; e++) {
      if (probes.done[e]) {
        engine_queue_[e] = -1;
      }
      if (probes.start[e]) {
        engine_queue_[e] = static_cast<int>(probes.start_jid[e] >> 5);
      }
    }
    if ((probes.trace & kTraceHarqReq) && !open_) {
      open_ = true;
      current_.jid = probes.harq_jid;
      current_.presented = sim_.cycle();
    }
    if (probes.harq_rsp) {
      if (!open_ || probes.harq_jid != current_.jid) {
        sim_.fail("a HARQ response without its request");
      }
      current_.answered = sim_.cycle();
      done.push_back(current_);
      open_ = false;
    }
  }

  // both engines decoding jobs of the flushed queue
  bool both_decoding() const { return engine_queue_[0] == flush_queue_ && engine_queue_[1] == flush_queue_; }

  std::vector<Reservation> done;
  uint64_t flush_rise = 0;
  uint64_t flush_fall = 0;

 private:
  Sim& sim_;
  int flush_queue_;
  bool flushing_ = false;
  bool open_ = false;
  int engine_queue_[2] = {-1, -1};
  Reservation current_;
};

// Queue 0 holds a chain of two 10-page code blocks on each of its 16 processes and is flushed
// while two long decodes of it run and queue 1 dispatches new data on processes that hold chains
// of their own. Every reservation of queue 1 from the flush request on must be answered within
// the operations that the manager can serve ahead of it (3 cycles for each flushed process and a
// few completions and transport-block ends of queue 1), far fewer cycles than the 320 pages
// freed. A new transport block of queue 0 must then be stored within a quota of exactly the
// flushed pages.
void test_harq_free_flush(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  ReservationWatch watch(env.sim(), 0);
  const TransportBlock& probe_tb = bench.tb_for_zc(1, 384, 2);
  const int cb_pages =
      gdr::geometry_of(bench.make_job(0, probe_tb, 0, tx_rate(probe_tb, 1.0 / 3.0, 2, -4.0), JobFields()).desc)
          .pages();
  const int flushed_pages = 16 * 2 * cb_pages;
  QueueSetup holder;
  holder.harq_quota = flushed_pages;
  env.setup_queue(0, holder);
  env.setup_queue(1, QueueSetup());

  // stored soft bits, all failing their CRC
  JobFields store;
  store.et_en = false;
  store.iter_limit = 1;
  std::vector<int> stored;
  for (int proc = 0; proc < 16; proc++) {
    const TransportBlock& tb = bench.tb_for_zc(1, 384, 2);
    store.harq_proc = proc;
    const std::vector<int> ids = bench.post_tb(0, tb, tx_rate(tb, 1.0 / 3.0, 2, -4.0), store);
    stored.insert(stored.end(), ids.begin(), ids.end());
  }
  std::vector<const TransportBlock*> q1_tb;
  JobFields small;
  small.iter_limit = 2;
  for (int proc = 0; proc < 16; proc++) {
    const TransportBlock& tb = bench.tb_for_zc(2, 64, 1);
    q1_tb.push_back(&tb);
    small.harq_proc = proc;
    const std::vector<int> ids = bench.post_tb(1, tb, tx_rate(tb, 0.5, 2, -6.0), small);
    stored.insert(stored.end(), ids.begin(), ids.end());
  }
  wait_all(bench, stored, 4000000);
  for (int id : stored) {
    require(bench, env.job(id).cpl.harq_stored && !env.job(id).cpl.tb_crc_ok,
            "a first transmission meant to leave its soft bits stored did not");
  }

  // two long decodes of queue 0 keep its flush open, and queue 1 sends new data meanwhile
  JobFields slow;
  slow.harq_en = false;
  slow.et_en = false;
  slow.iter_limit = 20;
  std::vector<int> slow_ids;
  const uint64_t posted = env.sim().cycle();
  for (int i = 0; i < 2; i++) {
    const TransportBlock& tb = bench.tb_for_zc(1, 384, 1);
    slow_ids.push_back(bench.post_tb(0, tb, tx_rate(tb, 1.0 / 3.0, 2, -4.0), slow).front());
  }

  // A flushing queue dispatches nothing, so both long decodes must be on the
  // engines before the request. Queue 1 then waits for an engine, and most of
  // its reservations fall after the first long decode, around the free.
  env.sim().wait_until([&] { return watch.both_decoding(); }, 400000,
                       "the two long decodes of queue 0 on both engines");
  std::printf("harq_free_flush: both long decodes on the engines %llu cycles after posting began\n",
              static_cast<unsigned long long>(env.sim().cycle() - posted));
  JobFields fresh;
  fresh.ndi = true;
  fresh.iter_limit = 2;
  for (int proc = 0; proc < 16; proc++) {
    const TransportBlock& tb = bench.tb_for_zc(2, 64, 1);
    fresh.harq_proc = proc;
    bench.post_tb(1, tb, tx_rate(tb, 0.5, 2, 6.0), fresh);
  }
  const uint64_t requested = env.sim().cycle();
  env.flush(0, 2000000);
  const uint64_t flushed = env.sim().cycle();
  env.step(3000);

  // the flushed quota serves queue 0 again at once
  JobFields again;
  again.harq_proc = 3;
  again.ndi = true;
  const TransportBlock& next = bench.tb_for_zc(1, 384, 2);
  const std::vector<int> next_ids = bench.post_tb(0, next, tx_rate(next, 1.0 / 3.0, 2, -4.0), again);
  bench.finish();
  for (int id : next_ids) {
    require(bench, env.job(id).cpl.harq_stored, "queue 0 was refused pages after its flush");
  }

  // the flush, six completions of two-page jobs with their transport-block ends, two
  // completions without HARQ, and the reservation's own APPEND after a new-data detach
  const uint64_t bound = 3 * 16 + 1 + 6 * (6 + 3) + 2 * 4 + 2 + 7;
  uint64_t longest = 0;
  uint64_t longest_before = 0;
  int after_request = 0;
  int after_free = 0;
  uint64_t nearest = 0;
  for (const ReservationWatch::Reservation& r : watch.done) {
    if ((r.jid >> 5) != 1) {
      continue;
    }
    const uint64_t latency = r.answered - r.presented;
    if (r.presented < requested) {
      longest_before = std::max(longest_before, latency);
      continue;
    }
    after_request++;
    if (r.presented >= watch.flush_fall) {
      if (after_free == 0) {
        nearest = r.presented - watch.flush_fall;
      }
      after_free++;
    }
    longest = std::max(longest, latency);
    if (latency > bound) {
      env.sim().fail("queue 1 reservation presented at cycle " + std::to_string(r.presented) + " answered after " +
                     std::to_string(latency) + " cycles, above " + std::to_string(bound));
    }
  }
  std::printf("harq_free_flush: %d pages flushed, flush_active %llu to %llu, %d queue-1 reservations after the "
              "request (%d after the free, the first %llu cycles after it), longest %llu cycles (%llu before the "
              "flush), bound %llu\n",
              flushed_pages, static_cast<unsigned long long>(watch.flush_rise),
              static_cast<unsigned long long>(watch.flush_fall), after_request, after_free,
              static_cast<unsigned long long>(nearest),
              static_cast<unsigned long long>(longest), static_cast<unsigned long long>(longest_before),
              static_cast<unsigned long long>(bound));
  require(bench, watch.flush_rise >= requested && watch.flush_fall > watch.flush_rise && watch.flush_fall <= flushed,
          "flush_active of queue 0 was not seen around the flush");
  for (int id : slow_ids) {
    require(bench, env.job(id).cpl.status == gdr::kStFlushed && env.job(id).cpl.iterations == slow.iter_limit,
            "job " + std::to_string(id) + " of queue 0 did not decode through the flush");
  }
  require(bench, after_free >= 4, "queue 1 dispatched too little after the chains were freed");
}

}  // namespace

std::vector<TestCase> harq_free_tests() {
  return {
      {"harq_free_flush", "a flush of long HARQ chains while another queue dispatches new data", true, true,
       test_harq_free_flush},
  };
}

}  // namespace gdr_tb
