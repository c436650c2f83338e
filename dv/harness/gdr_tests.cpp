#include "gdr_tests.h"

#include <algorithm>
#include <bitset>
#include <cstdio>
#include <map>
#include <set>
#include <stdexcept>

#include "gdr_probes.h"
#include "gdr_regs.h"

namespace gdr_tb {

int TestBench::max_zc(int limit) const {
  int best = 0;
  for (int zc : gdr::lifting_sizes()) {
    if (zc <= limit && zc <= env.lanes()) {
      best = std::max(best, zc);
    }
  }
  return best;
}

const TransportBlock& TestBench::new_tb(int bg, int a) {
  tbs_.push_back(make_transport_block(next_tb_++, bg, a, rng));
  return tbs_.back();
}

const TransportBlock& TestBench::tb_for_zc(int bg, int zc, int cb_count) {
  std::vector<int> sizes = gdr::lifting_sizes();
  std::sort(sizes.rbegin(), sizes.rend());
  for (int candidate : sizes) {
    if (candidate > zc || candidate > env.lanes()) {
      continue;
    }
    const int a = tbs_for_zc(bg, candidate, cb_count);
    if (a > 0) {
      return new_tb(bg, a);
    }
  }
  throw std::runtime_error("no transport block of " + std::to_string(cb_count) +
                           " code blocks fits the build");
}

Job TestBench::make_job(int queue, const TransportBlock& tb, int cb, const Transmission& tx,
                        const JobFields& fields) {
  CodeBlockJob cb_job = make_cb_job(tb, cb, tx, rng.next());
  Job job;
  job.queue = queue;
  job.desc = cb_job.desc;
  job.desc.harq_en = fields.harq_en;
  job.desc.harq_proc = fields.harq_proc;
  job.desc.ndi = fields.ndi;
  job.desc.et_en = fields.et_en;
  job.desc.iter_limit = fields.iter_limit;
  job.llrs = std::move(cb_job.llrs);
  job.tb = &tb;
  return job;
}

std::vector<int> TestBench::post_tb(int queue, const TransportBlock& tb, const Transmission& tx,
                                    const JobFields& fields) {
  std::vector<int> ids;
  for (int cb = 0; cb < tb.cb_count(); cb++) {
    ids.push_back(env.submit(make_job(queue, tb, cb, tx, fields), false));
  }
  env.doorbell(queue);
  return ids;
}

void TestBench::finish(uint64_t timeout) {
  env.wait_idle(timeout, "every job to complete");
  env.check_end();
}

namespace {

Transmission tx_at(const TransportBlock& tb, double rate, int qm, int rv = 0,
                   double snr_db = 100.0, int ncb = 0) {
  Transmission tx;
  tx.rv = rv;
  tx.qm = qm;
  tx.e = e_for_rate(tb, rate, qm);
  tx.ncb = ncb;
  tx.snr_db = snr_db;
  return tx;
}

void require(TestBench& bench, bool condition, const std::string& what) {
  if (!condition) {
    bench.env.sim().fail(what);
  }
}

void wait_job(TestBench& bench, int id, uint64_t timeout = 2000000) {
  Env& env = bench.env;
  const uint64_t limit = env.sim().cycle() + timeout;
  while (!env.job(id).done) {
    if (env.sim().cycle() >= limit) {
      env.sim().fail("job " + std::to_string(id) + " did not complete");
    }
    env.step(16);
  }
}

void wait_jobs(TestBench& bench, const std::vector<int>& ids) {
  for (int id : ids) {
    wait_job(bench, id);
  }
}

// one queue, one BG2 code block, rv0, early termination on
void test_bg2_single(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  const TransportBlock& tb = bench.new_tb(2, 200);
  bench.post_tb(0, tb, tx_at(tb, 0.5, 2), JobFields());
  bench.finish();
  require(bench, env.totals(0).ok == 1 && env.totals(0).tbs_checked == 1,
          "the code block was not decoded and checked");
}

void test_bg1_single(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  const TransportBlock& small = bench.new_tb(1, 1000);
  bench.post_tb(0, small, tx_at(small, 0.5, 2, 0, 4.0), JobFields());
  const TransportBlock& large = bench.tb_for_zc(1, bench.max_zc(), 1);
  JobFields fields;
  fields.harq_proc = 1;
  bench.post_tb(0, large, tx_at(large, 0.6, 4, 0, 9.0), fields);
  bench.finish();
  require(bench, env.totals(0).ok == 2, "both code blocks must decode");
}

void test_qm_all(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  const int qms[] = {1, 2, 4, 6, 8};
  const double snr[] = {3.0, 5.0, 11.0, 16.0, 22.0};
  int proc = 0;
  for (int i = 0; i < 5; i++) {
    const TransportBlock& bg2 = bench.new_tb(2, 480 + 64 * i);
    JobFields fields;
    fields.harq_proc = proc++;
    bench.post_tb(0, bg2, tx_at(bg2, 0.45, qms[i], 0, snr[i]), fields);
    const TransportBlock& bg1 = bench.new_tb(1, 1600 + 96 * i);
    fields.harq_proc = proc++;
    bench.post_tb(0, bg1, tx_at(bg1, 0.6, qms[i], 0, snr[i] + 1.0), fields);
  }
  bench.finish();
}

// every rv as a first transmission, then one block sent as rv0, rv2, rv3, rv1
void test_rv_all(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  for (int rv = 0; rv < 4; rv++) {
    const TransportBlock& tb = bench.new_tb(2, 640 + 32 * rv);
    JobFields fields;
    fields.harq_en = false;
    bench.post_tb(0, tb, tx_at(tb, 0.4, 2, rv, 100.0), fields);
  }
  const TransportBlock& tb = bench.new_tb(1, 2400);
  const int order[] = {0, 2, 3, 1};
  JobFields fields;
  fields.harq_proc = 5;
  for (int rv : order) {
    wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.9, 2, rv, -1.0), fields));
  }
  bench.finish();
}

// limited buffer, rv3 with E above Ncb and fillers in the window
void test_limited_buffer(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  const TransportBlock& bg1 = bench.tb_for_zc(1, bench.max_zc(), 1);
  const int kb1 = 22;
  const int ncb1 = (kb1 + 2) * bg1.seg.zc + 3 * bg1.seg.zc;
  JobFields fields;
  fields.harq_proc = 0;
  wait_jobs(bench, bench.post_tb(0, bg1, tx_at(bg1, 0.8, 2, 0, 1.0, ncb1), fields));
  Transmission rv3 = tx_at(bg1, 0.8, 2, 3, 1.0, ncb1);
  rv3.e = ((ncb1 - bg1.seg.f) * 3 / 2) / 2 * 2;
  wait_jobs(bench, bench.post_tb(0, bg1, rv3, fields));

  const TransportBlock& bg2 = bench.new_tb(2, 560);
  const int ncb2 = 12 * bg2.seg.zc + bg2.seg.zc / 2;
  fields.harq_proc = 1;
  Transmission small = tx_at(bg2, 0.5, 4, 3, 2.0, ncb2);
  small.e = (ncb2 - bg2.seg.f) * 5 / 2 / 4 * 4;
  bench.post_tb(0, bg2, small, fields);
  bench.finish();
}

void test_multi_cb(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  JobFields fields;
  const TransportBlock& bg1 = bench.tb_for_zc(1, 384, 3);
  bench.post_tb(0, bg1, tx_at(bg1, 0.75, 6, 0, 14.0), fields);
  const TransportBlock& bg2 = bench.tb_for_zc(2, 384, 2);
  fields.harq_proc = 1;
  bench.post_tb(1, bg2, tx_at(bg2, 0.5, 2, 0, 3.0), fields);
  const TransportBlock& crc16 = bench.new_tb(2, 1200);
  fields.harq_proc = 2;
  bench.post_tb(0, crc16, tx_at(crc16, 0.5, 2, 0, 3.0), fields);
  // a transport block whose last code block fails its CRC
  const TransportBlock& failing = bench.tb_for_zc(1, 384, 2);
  fields.harq_proc = 3;
  std::vector<Job> jobs;
  for (int cb = 0; cb < 2; cb++) {
    const double snr = cb == 0 ? 100.0 : -3.0;
    jobs.push_back(bench.make_job(1, failing, cb, tx_at(failing, 0.8, 2, 0, snr), fields));
  }
  for (const Job& job : jobs) {
    env.submit(job, false);
  }
  env.doorbell(1);
  bench.finish();
}

void test_harq_rv0rv2(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  JobFields fields;
  fields.harq_proc = 7;
  fields.iter_limit = 12;
  for (int round = 0; round < 2; round++) {
    const TransportBlock& tb = bench.tb_for_zc(round == 0 ? 2 : 1, 384, round == 0 ? 1 : 2);
    fields.ndi = round != 0;
    wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.85, 4, 0, 6.5), fields));
    wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.85, 4, 2, 6.5), fields));
  }
  bench.finish();
}

// retransmission with another Qm and E than the first transmission
void test_retx_qm_e(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  const TransportBlock& tb = bench.tb_for_zc(1, 256, 1);
  JobFields fields;
  fields.harq_proc = 2;
  wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.9, 6, 0, 9.0), fields));
  wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.7, 2, 2, 1.0), fields));
  wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.95, 8, 3, 12.0), fields));
  bench.finish();
}

struct Malformed {
  const char* what;
  int status;
  std::function<void(Job&)> corrupt;
};

// malformed descriptors among good ones
void test_malformed(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  const TransportBlock& good = bench.new_tb(2, 400);
  std::vector<Malformed> cases = {
      {"Zc not a lifting size", gdr::kStErrZc, [](Job& job) { job.desc.zc = 17; }},
      {"Qm 3", gdr::kStErrQm, [](Job& job) { job.desc.qm = 3; }},
      {"A beyond 255 code blocks", gdr::kStErrBg,
       [](Job& job) {
         job.desc.tbs = 1000000;
         job.desc.cb_count = 255;
       }},
      {"filler count off by 8", gdr::kStErrFiller, [](Job& job) { job.desc.filler += 8; }},
      {"Ncb below the core", gdr::kStErrNcb,
       [](Job& job) { job.desc.ncb = 12 * job.desc.zc - 1; }},
      {"E not a multiple of Qm", gdr::kStErrE, [](Job& job) { job.desc.e += 1; }},
      {"E zero", gdr::kStErrE, [](Job& job) { job.desc.e = 0; }},
      {"iteration limit zero", gdr::kStErrIter, [](Job& job) { job.desc.iter_limit = 0; }},
  };
  JobFields fields;
  fields.harq_en = false;
  for (const Malformed& entry : cases) {
    bench.post_tb(0, good, tx_at(good, 0.5, 2, 0, 4.0), fields);
    Job job = bench.make_job(0, good, 0, tx_at(good, 0.5, 2), fields);
    entry.corrupt(job);
    gdr::QueueConfig config;
    config.lanes = env.lanes();
    config.look_aside = env.look_aside();
    const int model = gdr::check_descriptor(job.desc, config, true);
    if (model != entry.status) {
      env.sim().fail(std::string("reference model gives status ") + std::to_string(model) +
                     " for " + entry.what + ", the parser chapter gives " +
                     std::to_string(entry.status));
    }
    env.submit(job);
  }

  // code block 1 with no transport block in progress
  const TransportBlock& multi = bench.tb_for_zc(2, 384, 2);
  env.submit(bench.make_job(0, multi, 1, tx_at(multi, 0.5, 2), fields));
  bench.post_tb(0, multi, tx_at(multi, 0.5, 2, 0, 3.0), fields);

  // retransmission whose Ncb differs from the stored process
  JobFields harq;
  harq.harq_proc = 9;
  const TransportBlock& stored = bench.tb_for_zc(1, 128, 1);
  wait_jobs(bench, bench.post_tb(0, stored, tx_at(stored, 0.9, 2, 0, -6.0), harq));
  Job geom = bench.make_job(0, stored, 0, tx_at(stored, 0.9, 2, 2, -6.0, 25 * stored.seg.zc), harq);
  const int geom_id = env.submit(geom);
  wait_job(bench, geom_id);
  require(bench, env.job(geom_id).cpl.status == gdr::kStErrHarqGeom,
          "retransmission with another Ncb was not reported as ERR_HARQ_GEOM");

  if (env.look_aside()) {
    Job misaligned = bench.make_job(0, good, 0, tx_at(good, 0.5, 2), fields);
    misaligned.llr_offset = 16;
    env.submit(misaligned);
    Job out = bench.make_job(0, good, 0, tx_at(good, 0.5, 2), fields);
    out.out_offset = 8;
    env.submit(out);
  }
  bench.post_tb(0, good, tx_at(good, 0.5, 2, 0, 4.0), fields);
  bench.finish();
}

// a queue flushed with jobs in flight while another queue runs
void test_flush(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  JobFields slow;
  slow.et_en = false;
  slow.iter_limit = 10;
  for (int i = 0; i < 6; i++) {
    const TransportBlock& tb = bench.tb_for_zc(1, 192, 1);
    slow.harq_proc = i;
    bench.post_tb(0, tb, tx_at(tb, 0.5, 2, 0, 3.0), slow);
  }
  JobFields quick;
  for (int i = 0; i < 4; i++) {
    const TransportBlock& tb = bench.new_tb(2, 320);
    quick.harq_proc = i;
    bench.post_tb(1, tb, tx_at(tb, 0.5, 2, 0, 4.0), quick);
  }
  env.step(static_cast<uint64_t>(bench.rng.uniform(1500, 6000)));
  env.flush(0, 2000000);
  const TransportBlock& after = bench.new_tb(2, 256);
  bench.post_tb(0, after, tx_at(after, 0.5, 2, 0, 4.0), quick);
  bench.finish();
  require(bench, env.totals(0).flushed >= 1, "the flush caught no job in flight");
}

uint32_t jid_of(const Job& job) {
  return static_cast<uint32_t>(job.queue * 32 + job.ring_index % 32);
}

// a queue flushed while its blocks decode in both engines and one of its HARQ
// prefetches is pending, with another queue running alongside. Where the core
// prefetches ahead of dispatch (look-aside), the pending prefetch must be one
// of those; otherwise it is the prefetch of a dispatched job.
void test_flush_busy(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  CoreWatch watch(env.sim());
  env.step(1);
  const bool ahead = env.sim().dut().probes.has_ahead && env.look_aside();
  const TransportBlock& large = bench.tb_for_zc(1, 384, 1);
  const int cb_pages =
      gdr::geometry_of(bench.make_job(0, large, 0, tx_at(large, 1.0 / 3.0, 2), JobFields()).desc).pages();
  QueueSetup flushed;
  flushed.harq_quota = 6 * cb_pages;
  flushed.pool_share = 128;
  env.setup_queue(0, flushed);
  env.setup_queue(1, QueueSetup());

  // stored soft bits, all failing their CRC: processes 1 to 4 of queue 0 and
  // 0 to 3 of queue 1
  JobFields store;
  store.et_en = false;
  store.iter_limit = 2;
  std::vector<int> stored;
  std::vector<const TransportBlock*> q0_tb(16, nullptr);
  for (int proc = 1; proc <= 4; proc++) {
    const TransportBlock& tb = bench.tb_for_zc(1, 384, 1);
    q0_tb[static_cast<size_t>(proc)] = &tb;
    store.harq_proc = proc;
    const std::vector<int> ids = bench.post_tb(0, tb, tx_at(tb, 1.0 / 3.0, 2, 0, -4.0), store);
    stored.insert(stored.end(), ids.begin(), ids.end());
  }
  std::vector<const TransportBlock*> q1_tb(16, nullptr);
  JobFields other;
  other.iter_limit = 6;
  for (int proc = 0; proc < 4; proc++) {
    const TransportBlock& tb = bench.tb_for_zc(2, 128, 1);
    q1_tb[static_cast<size_t>(proc)] = &tb;
    other.harq_proc = proc;
    const std::vector<int> ids = bench.post_tb(1, tb, tx_at(tb, 0.5, 2, 0, -6.0), other);
    stored.insert(stored.end(), ids.begin(), ids.end());
  }
  wait_jobs(bench, stored);
  for (int id : stored) {
    require(bench, env.job(id).cpl.harq_stored && !env.job(id).cpl.tb_crc_ok,
            "a first transmission meant to leave its soft bits stored did not");
  }

  // two long decodes of queue 0, one per engine, storing on processes 5 and 6
  JobFields slow;
  slow.et_en = false;
  slow.iter_limit = 20;
  std::vector<int> long_ids;
  for (int proc = 5; proc <= 6; proc++) {
    const TransportBlock& tb = bench.tb_for_zc(1, 384, 1);
    q0_tb[static_cast<size_t>(proc)] = &tb;
    slow.harq_proc = proc;
    const std::vector<int> ids = bench.post_tb(0, tb, tx_at(tb, 1.0 / 3.0, 2, 0, -4.0), slow);
    long_ids.insert(long_ids.end(), ids.begin(), ids.end());
  }
  // queue 1 alongside: retransmissions of its stored blocks that fail again,
  // then new blocks
  std::vector<int> alongside;
  for (int proc = 0; proc < 8; proc++) {
    other.harq_proc = proc;
    const bool retx = proc < 4;
    if (!retx) {
      q1_tb[static_cast<size_t>(proc)] = &bench.tb_for_zc(2, 128, 1);
    }
    const TransportBlock& tb = *q1_tb[static_cast<size_t>(proc)];
    const std::vector<int> ids =
        bench.post_tb(1, tb, tx_at(tb, 0.5, 2, retx ? 2 : 0, retx ? -6.0 : 2.0), other);
    alongside.insert(alongside.end(), ids.begin(), ids.end());
  }
  env.sim().wait_until([&] { return watch.decoding(0) == 2; }, 200000,
                       "queue 0 decoding in both engines");

  // retransmissions that combine with processes 1 to 4: the first two take
  // the queue's spare banks, the other two wait in the scheduler behind them.
  // Two new blocks wait after those.
  JobFields combine = store;
  std::vector<int> late;
  for (int proc = 1; proc <= 4; proc++) {
    combine.harq_proc = proc;
    const TransportBlock& tb = *q0_tb[static_cast<size_t>(proc)];
    const std::vector<int> ids = bench.post_tb(0, tb, tx_at(tb, 0.9, 2, 2, -4.0), combine);
    late.insert(late.end(), ids.begin(), ids.end());
  }
  for (int proc = 7; proc <= 8; proc++) {
    combine.harq_proc = proc;
    const TransportBlock& tb = bench.tb_for_zc(2, 64, 1);
    const std::vector<int> ids = bench.post_tb(0, tb, tx_at(tb, 0.5, 2, 0, 3.0), combine);
    late.insert(late.end(), ids.begin(), ids.end());
  }

  // the state: both engines on queue 0 and a prefetch of queue 0 pending. A
  // prefetch of a dispatched job must still owe a page, so that it outlasts
  // the register write of the flush.
  auto prefetch_pending = [&] {
    if (ahead) {
      return (env.sim().dut().probes.ahead_pending & 1u) != 0;
    }
    for (uint32_t jid : watch.pending_of(0)) {
      const int left = watch.pending[jid];
      if (left == CoreWatch::kNoHeader || left >= 64) {
        return true;
      }
    }
    return false;
  };
  env.sim().wait_until([&] { return watch.decoding(0) == 2 && prefetch_pending(); }, 200000,
                       std::string("queue 0 decoding in both engines with one of its HARQ prefetches pending") +
                           (ahead ? " ahead of dispatch" : ""));
  env.flush(0, 2000000);
  const uint64_t flushed_at = watch.flush_cycle[0];
  require(bench, flushed_at != 0, "flush_active of queue 0 never rose");
  const bool pending_at_flush = ahead ? watch.flush_ahead[0] : !watch.flush_pending[0].empty();
  std::printf("flush took effect at cycle %llu with %d engines on queue 0 and a prefetch %s%s\n",
              static_cast<unsigned long long>(flushed_at), watch.flush_engines[0],
              pending_at_flush ? "pending" : "no longer pending", ahead ? " ahead of dispatch" : "");
  require(bench, watch.flush_engines[0] == 2 && pending_at_flush,
          "the state was gone when the flush took effect");
  if (ahead) {
    require(bench, (env.sim().dut().probes.ahead_pending & 1u) == 0,
            "the prefetch ahead of dispatch is still pending after the flush");
  }

  env.wait_idle(2000000, "queue 1 and the flushed jobs");
  for (uint32_t jid : watch.flush_pending[0]) {
    const auto header = watch.header_cycle.find(jid);
    // a header prepared after the flush carries no pages
    if (header != watch.header_cycle.end() && header->second > flushed_at + 8) {
      require(bench, watch.header_mask[jid] == 0,
              "prefetch header of job " + hex(jid) + " sent after the flush carries pages " +
                  hex(watch.header_mask[jid]));
    }
  }
  // every job of queue 0 still decoding or waiting at the flush completes
  // FLUSHED; a job whose prefetch was pending writes back after the flush, so
  // it stores nothing. A job whose decode ended before the flush may have been
  // released before it, with its own status.
  std::vector<int> flushed_jobs = long_ids;
  flushed_jobs.insert(flushed_jobs.end(), late.begin(), late.end());
  int flushed_count = 0;
  for (int id : flushed_jobs) {
    const Job& job = env.job(id);
    // a descriptor the flush dropped before its fetch has no completion
    if (!job.done || job.cpl.tag != job.desc.tag) {
      continue;
    }
    const auto done_at = watch.done_cycle.find(jid_of(job));
    if (done_at != watch.done_cycle.end() && done_at->second < flushed_at) {
      require(bench, job.cpl.status == gdr::kStFlushed || job.cpl.status == gdr::kStOk,
              "job " + std::to_string(id) + ", decoded before the flush, completed with status " +
                  std::to_string(job.cpl.status));
      continue;
    }
    flushed_count++;
    require(bench, job.cpl.status == gdr::kStFlushed,
            "job " + std::to_string(id) + " of the flushed queue completed with status " +
                std::to_string(job.cpl.status));
    const std::vector<uint32_t>& pending = watch.flush_pending[0];
    if (std::find(pending.begin(), pending.end(), jid_of(job)) != pending.end()) {
      require(bench, !job.cpl.harq_stored,
              "job " + std::to_string(id) + ", whose prefetch was pending at the flush, reports its soft bits stored");
    }
  }
  require(bench, flushed_count >= watch.flush_engines[0],
          "fewer FLUSHED completions than jobs decoding at the flush");
  for (int id : alongside) {
    require(bench, env.job(id).done && env.job(id).cpl.status == gdr::kStOk,
            "a job of the queue running alongside did not complete OK");
  }
  if (ahead) {
    require(bench, env.sim().dut().probes.ahead_pages == 0,
            std::to_string(env.sim().dut().probes.ahead_pages) +
                " prefetch buffer pages held with no job in flight");
  }
  // pages, statistics and the free count against the model
  env.check_end();

  // the flushed queue's quota is whole again: six new chains fill it
  JobFields again;
  again.et_en = false;
  again.iter_limit = 2;
  std::vector<int> refill;
  for (int proc = 1; proc <= 6; proc++) {
    again.harq_proc = proc;
    const TransportBlock& tb = *q0_tb[static_cast<size_t>(proc)];
    const std::vector<int> ids = bench.post_tb(0, tb, tx_at(tb, 0.9, 2, proc <= 4 ? 2 : 0, -4.0), again);
    refill.insert(refill.end(), ids.begin(), ids.end());
  }
  // queue 1 combines again, so a page shared with queue 0 would show
  for (int proc = 0; proc < 4; proc++) {
    other.harq_proc = proc;
    const TransportBlock& tb = *q1_tb[static_cast<size_t>(proc)];
    alongside.push_back(bench.post_tb(1, tb, tx_at(tb, 0.5, 2, 3, 1.0), other).front());
  }
  bench.finish();
  for (int id : refill) {
    const Job& job = env.job(id);
    require(bench, watch.action[jid_of(job)] == 2 && job.cpl.harq_stored,
            "job " + std::to_string(id) + " on a process the flush freed was given HARQ action " +
                std::to_string(watch.action[jid_of(job)]) + " and stored " +
                std::to_string(job.cpl.harq_stored) + ", expected a new chain");
  }
  for (int q = 0; q < 2; q++) {
    const QueueTotals& totals = env.totals(q);
    require(bench, watch.accepted[q] == totals.completed,
            "queue " + std::to_string(q) + ": " + std::to_string(watch.accepted[q]) +
                " descriptors reached the parser, " + std::to_string(totals.completed) + " completed");
  }
  require(bench, env.totals(1).ok == env.totals(1).completed, "queue 1 has completions other than OK");
}

// reset in mid-traffic, then an access in the first cycle after release
void test_reset_traffic(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  JobFields fields;
  for (int i = 0; i < 4; i++) {
    const TransportBlock& tb = bench.tb_for_zc(i % 2 ? 2 : 1, 128, 1);
    fields.harq_proc = i;
    bench.post_tb(i % 2, tb, tx_at(tb, 0.6, 2, 0, 3.0), fields);
  }
  env.step(static_cast<uint64_t>(bench.rng.uniform(300, 3000)));
  env.reset_in_traffic(bench.rng.uniform(1, 6));

  // first cycle after release: a register write and, in the inline build, a
  // beat for a slot that is not posted, which must be taken and counted
  const uint64_t release = env.sim().cycle();
  if (!env.look_aside()) {
    StreamJob beat;
    beat.tuser = llr_tuser(5, 7, 1);
    beat.llrs.assign(kBeatLlrs, 9);
    beat.start_at = release;
    env.llr()->add(beat);
  }
  const RegAccess first = env.regs().write(GDR_REG_Q_WEIGHT(3), 5);
  require(bench, !first.error, "register write in the first cycle after reset failed");
  require(bench, first.start == release, "access did not start in the first cycle after reset");
  const RegAccess id = env.regs().read(GDR_REG_ID);
  require(bench, !id.error && id.data == GDR_ID_VALUE, "ID after reset reads " + hex(id.data));
  const RegAccess weight = env.regs().read(GDR_REG_Q_WEIGHT(3));
  require(bench, !weight.error && (weight.data & 0xffu) == 5,
          "write in the first cycle after reset was lost: weight reads " + hex(weight.data));
  env.regs().write(GDR_REG_Q_WEIGHT(3), 1);
  std::printf("first access accepted %llu cycles after release\n",
              static_cast<unsigned long long>(first.accepted - release));
  if (!env.look_aside()) {
    env.sim().wait_until([&] { return env.llr()->idle(); }, 1000, "the beat sent after reset");
    require(bench, env.read_reg(GDR_REG_DROP_COUNT) == 1,
            "the beat sent in the first cycle after reset was not counted as dropped");
  }

  env.identify();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  for (int i = 0; i < 4; i++) {
    const TransportBlock& tb = bench.tb_for_zc(i % 2 ? 1 : 2, 128, 1);
    fields.harq_proc = i;
    bench.post_tb(i % 2, tb, tx_at(tb, 0.6, 2, 0, 3.0), fields);
  }
  bench.finish();
}

// one queue's completion ring left full while another queue runs
void test_cpl_ring_full(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  QueueSetup full;
  full.cpl_log2 = 2;
  env.setup_queue(0, full);
  env.setup_queue(1, QueueSetup());
  env.pause_completions(0, true);
  const int ring = env.look_aside() ? 4 : kInlineRing;
  JobFields fields;
  fields.harq_en = false;
  const TransportBlock& tb = bench.new_tb(2, 160);
  for (int i = 0; i < ring + 4; i++) {
    Job job = bench.make_job(0, tb, 0, tx_at(tb, 0.5, 2), fields);
    job.stream_delay = 0;
    env.submit(job);
  }
  std::vector<int> other;
  for (int i = 0; i < 6; i++) {
    const TransportBlock& busy = bench.new_tb(2, 512);
    other.push_back(env.submit(bench.make_job(1, busy, 0, tx_at(busy, 0.5, 2, 0, 4.0), fields)));
  }
  wait_jobs(bench, other);
  env.step(2000);
  require(bench, env.pending(0) == 4,
          "queue 0 must hold exactly four jobs behind its full completion ring, holds " +
              std::to_string(env.pending(0)));
  env.pause_completions(0, false);
  bench.finish();
}

// E_STATUS of every queue against the expected bits; then, on each queue with a bit set,
// the error interrupt follows the enable and a write of one clears the bit
void check_error_status(TestBench& bench, const std::vector<uint32_t>& want) {
  Env& env = bench.env;
  Sim& sim = env.sim();
  uint32_t summary = 0;
  require(bench, (env.read_reg(GDR_REG_IRQ_STATUS) >> 16) == 0,
          "an error interrupt is high while every E_IRQ_EN is at its reset value");
  for (uint32_t q = 0; q < static_cast<uint32_t>(kQueues); q++) {
    require(bench, env.read_reg(GDR_REG_E_IRQ_EN(q)) == 0,
            "E_IRQ_EN of queue " + std::to_string(q) + " is not zero after reset");
    const uint32_t status = env.read_reg(GDR_REG_E_STATUS(q));
    require(bench, status == want[q], "E_STATUS of queue " + std::to_string(q) + " reads " +
                                          hex(status) + ", expected " + hex(want[q]));
    summary |= (want[q] != 0 ? 1u : 0u) << q;
  }
  require(bench, env.read_reg(GDR_REG_ERR_SUMMARY) == summary,
          "ERR_SUMMARY reads " + hex(env.read_reg(GDR_REG_ERR_SUMMARY)) + ", expected " +
              hex(summary));
  for (uint32_t q = 0; q < static_cast<uint32_t>(kQueues); q++) {
    if (want[q] == 0) {
      continue;
    }
    const std::string name = "queue " + std::to_string(q);
    require(bench, ((sim.dut().irq >> q) & 1u) == 0,
            "irq_o of " + name + " high with its error interrupt disabled and its ring consumed");
    env.write_reg(GDR_REG_E_IRQ_EN(q), GDR_E_ALL);
    sim.step(2);
    require(bench, ((sim.dut().irq >> q) & 1u) != 0, "error interrupt of " + name + " not raised");
    require(bench, GDR_IRQ_STATUS_ERROR(env.read_reg(GDR_REG_IRQ_STATUS), q) != 0,
            "IRQ_STATUS error bit of " + name + " clear");
    env.write_reg(GDR_REG_E_STATUS(q), ~want[q]);
    require(bench, env.read_reg(GDR_REG_E_STATUS(q)) == want[q],
            "writing one to the clear bits of E_STATUS changed " + name);
    env.write_reg(GDR_REG_E_STATUS(q), want[q]);
    sim.step(2);
    require(bench, env.read_reg(GDR_REG_E_STATUS(q)) == 0, "E_STATUS of " + name + " not cleared");
    require(bench, ((sim.dut().irq >> q) & 1u) == 0,
            "error interrupt of " + name + " still high after the clear");
    require(bench, ((env.read_reg(GDR_REG_ERR_SUMMARY) >> q) & 1u) == 0,
            "ERR_SUMMARY bit of " + name + " set after the clear");
    env.write_reg(GDR_REG_E_IRQ_EN(q), 0);
  }
}

// errors on the host master: one burst of the region gets an error response
void run_host_error(TestBench& bench, const char* region, bool write, int expect) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  Region* target = env.host()->region(region);
  ErrorRule rule;
  rule.write = write;
  rule.lo = target->lo;
  rule.hi = target->hi;
  rule.skip = 1;
  rule.count = 1;
  rule.resp = bench.rng.chance(0.5) ? kRespSlvErr : kRespDecErr;
  ErrorRule& added = env.host()->add_error(rule);
  JobFields fields;
  fields.harq_en = false;
  std::vector<int> ids;
  for (int i = 0; i < 4; i++) {
    const TransportBlock& tb = bench.new_tb(2, 240 + 8 * i);
    const std::vector<int> posted = bench.post_tb(i % 2, tb, tx_at(tb, 0.5, 2, 0, 5.0), fields);
    wait_jobs(bench, posted);
    ids.insert(ids.end(), posted.begin(), posted.end());
  }
  bench.finish();
  require(bench, added.hits == 1, std::string("no error was injected on the ") + region);
  // a lost completion and a failed descriptor fetch also set the queue's error status
  std::vector<uint32_t> want(kQueues, 0);
  if (expect == gdr::kStOk) {
    require(bench, env.totals(0).lost + env.totals(1).lost == 1,
            "the completion write error was not seen as one lost entry");
    for (int q = 0; q < 2; q++) {
      want[static_cast<size_t>(q)] = env.totals(q).lost == 1 ? GDR_E_CPL_WR : 0;
    }
    check_error_status(bench, want);
    return;
  }
  int hits = 0;
  for (int id : ids) {
    const Job& job = env.job(id);
    hits += job.cpl.status == expect;
    if (job.cpl.status == expect && expect == gdr::kStErrDescBus) {
      want[static_cast<size_t>(job.queue)] = GDR_E_DESC_RD;
    }
  }
  require(bench, hits == 1, "expected one completion with status " + std::to_string(expect) +
                                ", saw " + std::to_string(hits));
  check_error_status(bench, want);
}

void test_axi_err_desc(TestBench& bench) {
  run_host_error(bench, "descriptor rings", false, gdr::kStErrDescBus);
}
void test_axi_err_llr(TestBench& bench) {
  run_host_error(bench, "LLR buffers", false, gdr::kStErrLlrBus);
}
void test_axi_err_out(TestBench& bench) {
  run_host_error(bench, "output buffers", true, gdr::kStErrOutBus);
}
void test_axi_err_cpl(TestBench& bench) {
  run_host_error(bench, "completion rings", true, gdr::kStOk);
}

// errors on the HARQ master, read and write
void test_axi_err_harq(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  Region* harq = env.card()->region("HARQ region");
  JobFields fields;
  fields.harq_proc = 4;
  const TransportBlock& tb = bench.tb_for_zc(1, 128, 1);
  for (int kind = 0; kind < 2; kind++) {
    const bool write = kind == 1;
    env.card()->clear_errors();
    // rv0 stores, the retransmission reads (prefetch) and writes back
    wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.9, 2, 0, -4.0), fields));
    ErrorRule rule;
    rule.write = write;
    rule.lo = harq->lo;
    rule.hi = harq->hi;
    rule.count = 1;
    ErrorRule& added = env.card()->add_error(rule);
    wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.9, 2, 2, -4.0), fields));
    require(bench, added.hits == 1, std::string("no HARQ ") + (write ? "write" : "read") +
                                        " error was injected");
    // the process was dropped, so the next transmission starts afresh
    wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.9, 2, 3, -4.0), fields));
    fields.ndi = !fields.ndi;
    require(bench, env.read_reg(GDR_REG_E_STATUS(0)) == GDR_E_HARQ,
            std::string("E_STATUS of queue 0 after a HARQ ") + (write ? "write" : "read") +
                " error reads " + hex(env.read_reg(GDR_REG_E_STATUS(0))));
    env.write_reg(GDR_REG_E_STATUS(0), GDR_E_HARQ);
  }
  bench.finish();
  check_error_status(bench, std::vector<uint32_t>(kQueues, 0));
}

// a retransmission that needs more pages than remain in its quota
void test_harq_quota(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.strict_harq = true;
  const TransportBlock& tb = bench.tb_for_zc(1, 384, 2);
  QueueSetup tight;
  tight.harq_quota = gdr::geometry_of(bench.make_job(0, tb, 0, tx_at(tb, 0.8, 2), JobFields()).desc).pages();
  env.setup_queue(0, tight);
  env.setup_queue(1, QueueSetup());
  JobFields fields;
  fields.harq_proc = 1;
  wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.85, 2, 0, -2.0), fields));
  const TransportBlock& other = bench.tb_for_zc(2, 128, 1);
  bench.post_tb(1, other, tx_at(other, 0.8, 2, 0, -2.0), fields);
  wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.85, 2, 2, -2.0), fields));
  bench.finish();
}

// rv0, rv3, rv2 on one block after its pages were used by another queue
void test_harq_written_pages(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  JobFields fields;
  const TransportBlock& filler = bench.tb_for_zc(1, 384, 1);
  fields.harq_proc = 0;
  wait_jobs(bench, bench.post_tb(1, filler, tx_at(filler, 0.3, 2, 0, 100.0), fields));
  const TransportBlock& tb = bench.tb_for_zc(1, 384, 1);
  fields.harq_proc = 3;
  Transmission rv0 = tx_at(tb, 0.95, 2, 0, -1.0);
  wait_jobs(bench, bench.post_tb(0, tb, rv0, fields));
  Transmission rv3 = tx_at(tb, 0.95, 2, 3, -1.0);
  rv3.e = 2 * 1344;
  wait_jobs(bench, bench.post_tb(0, tb, rv3, fields));
  wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.95, 2, 2, -1.0), fields));
  bench.finish();
}

// a malformed block in the middle of a retransmitted transport block
void test_harq_mid_malformed(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  const TransportBlock& tb = bench.tb_for_zc(1, 384, 3);
  JobFields fields;
  fields.harq_proc = 6;
  wait_jobs(bench, bench.post_tb(0, tb, tx_at(tb, 0.9, 4, 0, 4.0), fields));
  std::vector<Job> jobs;
  for (int cb = 0; cb < 3; cb++) {
    jobs.push_back(bench.make_job(0, tb, cb, tx_at(tb, 0.9, 4, 2, 4.0), fields));
  }
  jobs[1].desc.qm = 5;
  for (const Job& job : jobs) {
    env.submit(job, false);
  }
  env.doorbell(0);
  bench.finish();
}

// cycles per iteration with early termination off, from two iteration limits
void test_iteration_cycles(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  struct Point {
    int bg;
    double rate;
  };
  const Point points[] = {{1, 0.34}, {1, 0.89}, {2, 0.25}, {2, 0.6}};
  for (const Point& point : points) {
    const TransportBlock& tb = bench.tb_for_zc(point.bg, bench.max_zc(), 1);
    const Transmission tx = tx_at(tb, point.rate, 2, 0, 3.0);
    int cycles[2] = {0, 0};
    int layers = 0;
    const int limits[2] = {2, 6};
    for (int i = 0; i < 2; i++) {
      JobFields fields;
      fields.harq_en = false;
      fields.et_en = false;
      fields.iter_limit = limits[i];
      Job job = bench.make_job(0, tb, 0, tx, fields);
      const int id = env.submit(job);
      wait_job(bench, id);
      cycles[i] = static_cast<int>(env.job(id).cpl.cycles);
      const gdr::CbGeometry geom = gdr::geometry_of(job.desc);
      const gdr::Recovered fresh = gdr::rate_recover(geom, job.desc.rv, job.desc.qm, job.llrs);
      layers = gdr::active_layers(geom, fresh.highest);
    }
    const double per_iteration = (cycles[1] - cycles[0]) / 4.0;
    const int circulants = gdr::base_graph(point.bg).edges_in_rows(layers);
    std::printf("BG%d %d layers: %d circulants, %.1f cycles per iteration (%.3f)\n", point.bg,
                layers, circulants, per_iteration, per_iteration / circulants);
    require(bench, per_iteration <= 1.15 * circulants,
            "BG" + std::to_string(point.bg) + " with " + std::to_string(layers) +
                " layers takes " + std::to_string(per_iteration) + " cycles per iteration, above 1.15 times " +
                std::to_string(circulants) + " circulants");
  }
  bench.finish();
}

// inline build: 16 queues each holding a full-size BG1 rate-1/3 block in the
// LLR pool at once, with the next block of every queue streaming behind it
void test_pool_full16(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.llr()->round_robin = true;
  env.stream_delay_max = 0;
  for (int q = 0; q < kQueues; q++) {
    env.setup_queue(q, QueueSetup());
  }
  std::set<int> first;
  std::set<int> streamed;
  env.llr()->on_done = [&](const StreamJob& job) { streamed.insert(job.job); };

  // every descriptor is written first and the doorbells follow back to back,
  // so the streams of all queues start together
  JobFields fields;
  int pages = 0;
  for (int round = 0; round < 2; round++) {
    for (int q = 0; q < kQueues; q++) {
      const TransportBlock& tb = bench.tb_for_zc(1, 384, 1);
      fields.harq_proc = round;
      const int id = env.submit(bench.make_job(q, tb, 0, tx_at(tb, 1.0 / 3.0, 2, 0, 1.0), fields), false);
      if (round == 0) {
        first.insert(id);
        pages = (env.job(id).desc.e + gdr::kPoolPageLlrs - 1) / gdr::kPoolPageLlrs;
      }
    }
  }
  require(bench, env.job(*first.begin()).desc.zc == 384 && pages >= 12,
          "the blocks are not full-size BG1 rate-1/3 blocks");
  for (int q = 0; q < kQueues; q++) {
    env.doorbell(q);
  }

  // the first blocks end within a few beats of each other, long before any
  // block can be decoded and completed
  env.sim().wait_until(
      [&] {
        for (int id : first) {
          if (streamed.count(id) == 0) {
            return false;
          }
        }
        return true;
      },
      200000, "the first block of every queue");
  require(bench, env.completions() == 0, "a block completed before every queue's first block had arrived");
  std::printf("cycle %llu: the first blocks of all 16 queues are in the pool, %d pages each\n",
              static_cast<unsigned long long>(env.sim().cycle()), pages);
  bench.finish();
  env.llr()->on_done = nullptr;
  const uint32_t drops = env.read_reg(GDR_REG_DROP_COUNT);
  require(bench, drops == 0, std::to_string(drops) + " input beats were dropped");
  for (int q = 0; q < kQueues; q++) {
    require(bench, env.totals(q).ok == 2, "queue " + std::to_string(q) + " did not decode both blocks");
  }
}

// one queue floods jobs that are long in the front end and cheap to decode
// (BG2, E far above Ncb) while seven weight-1 queues offer their share of the
// engines; each of the seven must get its engine and front-end cycles
void test_fe_flood(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  if (!env.look_aside()) {
    env.llr()->round_robin = true;
  }
  const int queues = 8;
  const int flood = 0;
  const int blocks_each = 8;
  const int flood_depth = 4;

  const TransportBlock& cheap = bench.tb_for_zc(2, 64, 1);
  Transmission flood_tx = tx_at(cheap, 0.5, 2, 0, 100.0);
  flood_tx.e = 16 * cheap.n() / 2 * 2;
  JobFields flood_fields;
  flood_fields.harq_en = false;
  flood_fields.iter_limit = 8;
  const TransportBlock& heavy = bench.tb_for_zc(1, 384, 1);
  Transmission share_tx = tx_at(heavy, 0.5, 2, 0, 2.0);
  share_tx.e = 21120;
  JobFields share_fields;
  share_fields.harq_en = false;
  share_fields.et_en = false;
  share_fields.iter_limit = 8;

  // front-end cycles of a job as the parser counts them: phase-A beats plus
  // one cycle per transmitted column
  auto fe_cycles = [&](const Job& job) {
    const gdr::CbGeometry geom = gdr::geometry_of(job.desc);
    const gdr::Recovered fresh = gdr::rate_recover(geom, job.desc.rv, job.desc.qm, job.llrs);
    return (job.desc.e + kBeatLlrs - 1) / kBeatLlrs + gdr::active_columns(geom, fresh.highest);
  };
  const Job flood_job = bench.make_job(flood, cheap, 0, flood_tx, flood_fields);
  const Job share_job = bench.make_job(1, heavy, 0, share_tx, share_fields);
  const int flood_fe = fe_cycles(flood_job);
  const int share_fe = fe_cycles(share_job);
  const int flood_pages = (flood_tx.e + gdr::kPoolPageLlrs - 1) / gdr::kPoolPageLlrs;
  for (int q = 0; q < queues; q++) {
    QueueSetup setup;
    if (q == flood) {
      setup.pool_share = flood_depth * flood_pages;
    }
    env.setup_queue(q, setup);
  }
  const gdr::CbGeometry share_geom = gdr::geometry_of(share_job.desc);
  const gdr::Recovered share_fresh =
      gdr::rate_recover(share_geom, 0, share_tx.qm, share_job.llrs);
  const int share_cycles = share_fields.iter_limit *
                           Env::iteration_budget(1, gdr::active_layers(share_geom, share_fresh.highest));
  // one weight-1 queue is owed a quarter of one engine
  const uint64_t interval = static_cast<uint64_t>(share_cycles) * queues / 2;

  struct Posted {
    int id;
    uint64_t arrival;
  };
  std::vector<std::vector<Posted>> posted(static_cast<size_t>(queues));
  std::vector<uint64_t> next_arrival(static_cast<size_t>(queues));
  std::vector<std::deque<uint64_t>> backlog(static_cast<size_t>(queues));
  std::vector<int> arrived(static_cast<size_t>(queues), 0);
  const uint64_t start = env.sim().cycle();
  for (int q = 1; q < queues; q++) {
    next_arrival[static_cast<size_t>(q)] = start + static_cast<uint64_t>(bench.rng.uniform(0, static_cast<int>(interval)));
  }
  auto in_flight = [&](int q) {
    int count = 0;
    for (const Posted& entry : posted[static_cast<size_t>(q)]) {
      count += !env.job(entry.id).done;
    }
    return count;
  };
  uint64_t window_end = start;
  bool arriving = true;
  while (arriving) {
    arriving = false;
    for (int q = 1; q < queues; q++) {
      const size_t index = static_cast<size_t>(q);
      if (arrived[index] < blocks_each) {
        arriving = true;
        if (env.sim().cycle() >= next_arrival[index]) {
          backlog[index].push_back(env.sim().cycle());
          arrived[index]++;
          next_arrival[index] += interval;
          window_end = env.sim().cycle();
        }
      }
      while (!backlog[index].empty() && in_flight(q) < 2) {
        const int id = env.submit(bench.make_job(q, heavy, 0, share_tx, share_fields));
        posted[index].push_back(Posted{id, backlog[index].front()});
        backlog[index].pop_front();
      }
    }
    while (arriving && in_flight(flood) < flood_depth) {
      const int id = env.submit(bench.make_job(flood, cheap, 0, flood_tx, flood_fields));
      posted[flood].push_back(Posted{id, env.sim().cycle()});
    }
    env.step(4);
  }
  for (int q = 1; q < queues; q++) {
    while (!backlog[static_cast<size_t>(q)].empty()) {
      const size_t index = static_cast<size_t>(q);
      const int id = env.submit(bench.make_job(q, heavy, 0, share_tx, share_fields));
      posted[index].push_back(Posted{id, backlog[index].front()});
      backlog[index].pop_front();
    }
  }
  bench.finish(20000000);

  // a job counts when it arrived at least two intervals before the end of the
  // window, and is served when it completed inside the window
  const double span = static_cast<double>(window_end - start);
  const uint64_t demand_end = window_end - 2 * interval;
  std::printf("interval %llu cycles, window %.0f cycles, front end %d cycles per flooding job and %d per other job\n",
              static_cast<unsigned long long>(interval), span, flood_fe, share_fe);
  std::printf("queue jobs engine_share fe_share engine_served fe_served\n");
  std::vector<int> missed;
  for (int q = 0; q < queues; q++) {
    const int fe = q == flood ? flood_fe : share_fe;
    double engine_used = 0.0;
    double fe_used = 0.0;
    double engine_demand = 0.0;
    double engine_served = 0.0;
    double fe_demand = 0.0;
    double fe_served = 0.0;
    for (const Posted& entry : posted[static_cast<size_t>(q)]) {
      const Job& job = env.job(entry.id);
      const bool inside = job.completed <= window_end;
      if (inside) {
        engine_used += job.cpl.cycles;
        fe_used += fe;
      }
      if (entry.arrival < demand_end) {
        engine_demand += job.cpl.cycles;
        fe_demand += fe;
        engine_served += inside ? job.cpl.cycles : 0.0;
        fe_served += inside ? fe : 0.0;
      }
    }
    const double counted = static_cast<double>(demand_end - start);
    const double engine_fraction = engine_served / std::min(engine_demand, 2.0 * counted / queues);
    const double fe_fraction = fe_served / std::min(fe_demand, counted / queues);
    std::printf("%5d %4zu %12.3f %8.3f %13.3f %9.3f\n", q, posted[static_cast<size_t>(q)].size(),
                engine_used / (2.0 * span), fe_used / span, engine_fraction, fe_fraction);
    if (q == flood) {
      continue;
    }
    if (engine_demand <= 0.0 || engine_fraction < 0.95 || fe_fraction < 0.95) {
      missed.push_back(q);
    }
  }
  std::string queues_missed;
  for (int q : missed) {
    queues_missed += " " + std::to_string(q);
  }
  require(bench, missed.empty(),
          "queues" + queues_missed + " got less than 95% of their engine or front-end cycles");
}

// register map: reset values, error responses, read-only writes
void test_registers(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  struct Reset {
    uint32_t addr;
    uint32_t mask;
    uint32_t value;
  };
  std::vector<Reset> resets = {
      {GDR_REG_CTRL, 0xffffffffu, 0},          {GDR_REG_STATUS, 0xffffffffu, 0},
      {GDR_REG_QUANTUM, 0xfffffu, 1024},       {GDR_REG_FE_QUANTUM, 0xfffffu, 1024},
      {GDR_REG_IRQ_STATUS, 0xffffu, 0},        {GDR_REG_DROP_COUNT, 0xffffffffu, 0},
  };
  for (uint32_t q = 0; q < static_cast<uint32_t>(kQueues); q++) {
    resets.push_back({GDR_REG_Q_CTRL(q), 0x7u, 0});
    resets.push_back({GDR_REG_Q_WEIGHT(q), 0xffu, 1});
    resets.push_back({GDR_REG_Q_HARQ_QUOTA(q), 0x1fffu, 0});
    resets.push_back({GDR_REG_Q_POOL_SHARE(q), 0x3ffu, 32});
    resets.push_back({GDR_REG_Q_SLOT_LIMIT(q), 0x3fu, 4});
    resets.push_back({GDR_REG_Q_ITER_CAP(q), 0x1fu, 31});
    resets.push_back({GDR_REG_Q_RING_CFG(q), 0x1f1fu, 0x0505});
    resets.push_back({GDR_REG_Q_IRQ_CFG(q), 0xffff00ffu, 1});
    resets.push_back({GDR_REG_S_COMPLETED(q), 0xffffffffu, 0});
  }
  if (!env.look_aside()) {
    resets.push_back({GDR_REG_FREE_PAGES, 0x3fffu, 1024});
  }
  for (const Reset& entry : resets) {
    const RegAccess access = env.regs().read(entry.addr);
    require(bench, !access.error, "read of " + hex(entry.addr) + " answered with an error");
    require(bench, (access.data & entry.mask) == entry.value,
            "register " + hex(entry.addr) + " resets to " + hex(access.data & entry.mask) +
                ", the register table gives " + hex(entry.value));
  }

  std::vector<uint32_t> unmapped = {0x030, 0x0fc, 0x101, 0x502, 0x510, 0x51c, 0x700, 0x3fffc};
  if (env.look_aside()) {
    unmapped.push_back(GDR_DESC_WINDOW(0, 0, 0));
    unmapped.push_back(GDR_CPL_WINDOW(3, 1, 2));
  }
  for (uint32_t addr : unmapped) {
    const RegAccess read = env.regs().read(addr);
    require(bench, read.error, "read of unmapped " + hex(addr) + " was not answered with an error");
    const RegAccess write = env.regs().write(addr, 0xffffffffu);
    require(bench, write.error, "write to unmapped " + hex(addr) + " was not answered with an error");
  }
  const RegAccess ro = env.regs().write(GDR_REG_ID, 0);
  require(bench, !ro.error, "write to ID answered with an error");
  require(bench, env.read_reg(GDR_REG_ID) == GDR_ID_VALUE, "write to ID changed it");

  // byte strobes on a read-write register
  env.write_reg(GDR_REG_QUANTUM, 0x000abcde);
  env.regs().write(GDR_REG_QUANTUM, 0x00012345, 0x1);
  require(bench, (env.read_reg(GDR_REG_QUANTUM) & 0xfffffu) == 0xabc45,
          "byte strobes of QUANTUM not applied, reads " + hex(env.read_reg(GDR_REG_QUANTUM)));
  env.write_reg(GDR_REG_QUANTUM, 1024);

  if (!env.look_aside()) {
    // the descriptor window holds what was written, words 12 to 15 read zero
    env.write_reg(GDR_DESC_WINDOW(2, 7, 3), 0x12345678u);
    require(bench, env.read_reg(GDR_DESC_WINDOW(2, 7, 3)) == 0x12345678u, "descriptor window word lost");
    env.write_reg(GDR_DESC_WINDOW(2, 7, 13), 0xffffffffu);
    require(bench, env.read_reg(GDR_DESC_WINDOW(2, 7, 13)) == 0, "descriptor window word 13 not zero");
  }
  env.check_free_pages = !env.look_aside();
  env.check_end();
}

// interrupt coalescing by count and by timer
void test_irq(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  QueueSetup count;
  count.irq_count = 3;
  env.setup_queue(0, count);
  QueueSetup timer;
  timer.irq_count = 0;
  timer.irq_timer = 600;
  env.setup_queue(1, timer);
  env.pause_completions(0, true);
  env.pause_completions(1, true);
  JobFields fields;
  fields.harq_en = false;
  const TransportBlock& tb = bench.new_tb(2, 160);
  Sim& sim = env.sim();

  std::vector<int> ids;
  for (int i = 0; i < 2; i++) {
    ids.push_back(env.submit(bench.make_job(0, tb, 0, tx_at(tb, 0.5, 2), fields)));
  }
  auto cpl_pi = [&](int q) {
    return static_cast<int>(env.read_reg(GDR_REG_Q_CPL_PI(static_cast<uint32_t>(q))) & 0xffffu);
  };
  sim.wait_until([&] { return cpl_pi(0) == 2; }, 200000, "two completions on queue 0");
  sim.step(8);
  require(bench, (sim.dut().irq & 1u) == 0, "irq_o[0] high with two of three completions");
  env.submit(bench.make_job(0, tb, 0, tx_at(tb, 0.5, 2), fields));
  sim.wait_until([&] { return cpl_pi(0) == 3; }, 200000, "third completion on queue 0");
  sim.step(4);
  require(bench, (sim.dut().irq & 1u) != 0, "irq_o[0] low with three completions");
  require(bench, (env.read_reg(GDR_REG_IRQ_STATUS) & 1u) != 0, "IRQ_STATUS bit 0 clear");

  env.submit(bench.make_job(1, tb, 0, tx_at(tb, 0.5, 2), fields));
  sim.wait_until([&] { return cpl_pi(1) == 1; }, 200000, "completion on queue 1");
  const uint64_t seen = sim.cycle();
  sim.wait_until([&] { return (sim.dut().irq & 2u) != 0; }, 2000, "timer interrupt of queue 1");
  require(bench, sim.cycle() - seen <= 600 + 8, "timer interrupt later than its timer");

  env.pause_completions(0, false);
  env.pause_completions(1, false);
  sim.step(4);
  require(bench, (sim.dut().irq & 3u) == 0, "interrupts stay high after the rings were consumed");
  bench.finish();
}

// inline build: code blocks back to back and interleaved across queues
void test_in_interleave(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.llr()->interleave = true;
  env.stream_delay_max = 0;
  for (int q = 0; q < 4; q++) {
    env.setup_queue(q, QueueSetup());
  }
  JobFields fields;
  for (int round = 0; round < 3; round++) {
    for (int q = 0; q < 4; q++) {
      const int cbs = (q + round) % 3 == 0 ? 2 : 1;
      const TransportBlock& tb = bench.tb_for_zc(q % 2 ? 2 : 1, cbs > 1 ? 384 : 64, cbs);
      fields.harq_proc = round;
      bench.post_tb(q, tb, tx_at(tb, 0.7, 4, 0, 9.0), fields);
    }
  }
  bench.finish();
}

// inline build: beats of slots not posted and of an earlier generation
void test_in_late_beats(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  JobFields fields;
  fields.harq_en = false;
  const TransportBlock& tb = bench.new_tb(2, 320);
  const uint32_t drops_before = env.read_reg(GDR_REG_DROP_COUNT);

  Job first = bench.make_job(0, tb, 0, tx_at(tb, 0.5, 2), fields);
  first.generation = 0x40;
  wait_job(bench, env.submit(first));

  int stray_beats = 0;
  auto stray = [&](int slot, int generation, int beats) {
    StreamJob job;
    job.tuser = llr_tuser(0, slot, generation);
    job.llrs.assign(static_cast<size_t>(beats) * kBeatLlrs, 7);
    job.start_at = env.sim().cycle();
    env.llr()->add(job);
    stray_beats += beats;
  };
  stray(0, 0x40, 3);  // slot whose job has completed
  stray(9, 0, 2);     // slot never posted
  env.wait_idle(100000, "stray beats");

  Job second = bench.make_job(0, tb, 0, tx_at(tb, 0.5, 2, 0, 4.0), fields);
  second.generation = 0x41;
  second.stream_delay = 40;
  env.submit(second);
  stray(1, 0x40, 4);  // earlier generation of the slot just posted
  bench.finish();
  const uint32_t drops = env.read_reg(GDR_REG_DROP_COUNT) - drops_before;
  require(bench, drops == static_cast<uint32_t>(stray_beats),
          "DROP_COUNT grew by " + std::to_string(drops) + ", " + std::to_string(stray_beats) +
              " beats were sent for slots that were not posted");
}

// inline build: malformed jobs retired before their beats arrive, in slots
// never used and in slots whose last job was decoded, then the next job of
// each slot
void test_in_retired_beats(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  JobFields fields;
  fields.harq_en = false;
  JobFields slow = fields;
  slow.et_en = false;
  slow.iter_limit = 31;
  const TransportBlock& large = bench.tb_for_zc(1, 384);
  const TransportBlock& small = bench.tb_for_zc(2, 32);
  const TransportBlock& medium = bench.tb_for_zc(2, 384);
  const uint32_t drops_before = env.read_reg(GDR_REG_DROP_COUNT);
  int late_beats = 0;

  // the long decode holds the completions of the malformed jobs behind it,
  // so their slots stay posted while their late beats arrive
  auto retire_early = [&](const std::vector<int>& generations) {
    env.submit(bench.make_job(0, large, 0, tx_at(large, 1.0 / 3.0, 2, 0, 4.0), slow), false);
    std::vector<int> malformed;
    for (int generation : generations) {
      Job job = bench.make_job(0, medium, 0, tx_at(medium, 0.5, 2), fields);
      job.desc.iter_limit = 0;
      job.generation = generation;
      job.stream_delay = 3000;
      late_beats += (job.desc.e + kBeatLlrs - 1) / kBeatLlrs;
      malformed.push_back(env.submit(job, false));
    }
    env.doorbell(0);
    wait_jobs(bench, malformed);
    env.wait_idle(100000, "the late beats");
  };
  // a full ring of good jobs, so every slot is used again once
  auto run_ring = [&] {
    std::vector<int> ids;
    for (int i = 0; i < kInlineRing; i++) {
      ids.push_back(env.submit(bench.make_job(0, small, 0, tx_at(small, 0.5, 2), fields), false));
      if (ids.size() % 8 == 0) {
        env.doorbell(0);
        wait_jobs(bench, ids);
      }
    }
  };

  // rings 1 and 2 are fresh slots, with generations 5 and 0
  retire_early({5, 0});
  run_ring();
  // rings 36 and 37 follow decoded jobs in their slots
  retire_early({-1, -1});
  run_ring();
  bench.finish();
  const uint32_t drops = env.read_reg(GDR_REG_DROP_COUNT) - drops_before;
  require(bench, drops == static_cast<uint32_t>(late_beats),
          "DROP_COUNT grew by " + std::to_string(drops) + ", " + std::to_string(late_beats) +
              " beats arrived for jobs released before their first beat");
}

// inline build: E above the share, a share overrun, and LLR counts that disagree with E
void test_in_share(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  QueueSetup small;
  small.pool_share = 1;
  env.setup_queue(2, small);
  QueueSetup parked;
  parked.pool_share = 2;
  parked.enable = false;
  env.setup_queue(3, parked);
  env.setup_queue(4, QueueSetup());
  env.setup_queue(5, QueueSetup());
  JobFields fields;
  fields.harq_en = false;

  const TransportBlock& big = bench.new_tb(2, 1600);
  Transmission over = tx_at(big, 0.5, 2, 0, 4.0);
  over.e = 2112;
  env.submit(bench.make_job(2, big, 0, over, fields));

  const TransportBlock& page = bench.new_tb(2, 960);
  Transmission one_page = tx_at(page, 0.5, 2, 0, 4.0);
  one_page.e = 2048;
  std::vector<int> parked_jobs;
  for (int i = 0; i < 3; i++) {
    Job job = bench.make_job(3, page, 0, one_page, fields);
    job.stream_delay = 0;
    if (i == 2) {
      job.status_in = gdr::kStErrPool;
    }
    parked_jobs.push_back(env.submit(job));
  }

  const TransportBlock& counted = bench.new_tb(2, 400);
  Transmission tx = tx_at(counted, 0.5, 2, 0, 4.0);
  Job short_job = bench.make_job(4, counted, 0, tx, fields);
  short_job.llrs.resize(short_job.llrs.size() - 10);
  env.submit(short_job);
  Job long_job = bench.make_job(4, counted, 0, tx, fields);
  long_job.llrs.resize(long_job.llrs.size() + 40, 3);
  env.submit(long_job);

  for (int i = 0; i < 5; i++) {
    const TransportBlock& tb = bench.new_tb(2, 480);
    env.submit(bench.make_job(5, tb, 0, tx_at(tb, 0.5, 2, 0, 4.0), fields));
  }
  env.sim().wait_until([&] { return env.llr()->idle(); }, 200000, "streams of the parked queue");
  env.step(200);
  env.set_enable(3, true);
  bench.finish();
  // the overrunning queues lost beats in the pool, the others none
  std::vector<uint32_t> want(kQueues, 0);
  want[2] = GDR_E_POOL_DROP;
  want[3] = GDR_E_POOL_DROP;
  check_error_status(bench, want);
}

// pseudo-random jobs on fixed seeds
void test_random(TestBench& bench) {
  Env& env = bench.env;
  Rng& rng = bench.rng;
  env.start();
  const int queues = 4;
  for (int q = 0; q < queues; q++) {
    QueueSetup setup;
    setup.weight = rng.uniform(1, 4);
    setup.iter_cap = rng.chance(0.2) ? rng.uniform(2, 10) : 31;
    env.setup_queue(q, setup);
  }
  struct Open {
    const TransportBlock* tb = nullptr;
    JobFields fields;
    std::vector<int> ids;
    int transmissions = 0;
  };
  std::vector<Open> open(static_cast<size_t>(queues));
  std::vector<char> ndis(static_cast<size_t>(queues * 16), 0);
  const int rvs[] = {0, 2, 3, 1};
  for (int round = 0; round < 24; round++) {
    const int q = rng.uniform(0, queues - 1);
    Open& slot = open[static_cast<size_t>(q)];
    // one transport block per queue at a time, so a CRC pass frees its pages
    // before the process is used again
    wait_jobs(bench, slot.ids);
    bool retransmit = slot.tb != nullptr && slot.transmissions < 4 && rng.chance(0.5);
    if (retransmit) {
      const Job& last = env.job(slot.ids.back());
      retransmit = last.cpl.status == gdr::kStOk && !last.cpl.tb_crc_ok;
    }
    if (!retransmit) {
      const int bg = rng.uniform(1, 2);
      const int cbs = rng.chance(0.2) ? 2 : 1;
      const int zc_limit = cbs > 1 ? 384 : rng.pick(std::vector<int>{32, 64, 128, 384});
      slot.tb = &bench.tb_for_zc(bg, zc_limit, cbs);
      slot.fields.harq_en = rng.chance(0.7);
      slot.fields.harq_proc = rng.uniform(0, 15);
      char& ndi = ndis[static_cast<size_t>(q * 16 + slot.fields.harq_proc)];
      ndi = static_cast<char>(!ndi);
      slot.fields.ndi = ndi != 0;
      slot.fields.et_en = rng.chance(0.8);
      slot.fields.iter_limit = rng.uniform(1, 12);
      slot.transmissions = 0;
    }
    Transmission tx;
    tx.rv = rvs[slot.transmissions % 4];
    tx.qm = rng.pick(std::vector<int>{1, 2, 4, 6, 8});
    tx.e = e_for_rate(*slot.tb, 0.3 + 0.6 * rng.real(), tx.qm);
    tx.snr_db = rng.chance(0.3) ? 100.0 : 2.0 * tx.qm + rng.uniform(-2, 6);
    slot.transmissions++;
    slot.ids.clear();
    for (int cb = 0; cb < slot.tb->cb_count(); cb++) {
      Job job = bench.make_job(q, *slot.tb, cb, tx, slot.fields);
      if (rng.chance(0.08)) {
        job.desc.iter_limit = 0;
      }
      slot.ids.push_back(env.submit(job, false));
    }
    env.doorbell(q);
    env.step(static_cast<uint64_t>(rng.uniform(0, 400)));
  }
  bench.finish();
}

std::vector<TestCase> build_registry() {
  std::vector<TestCase> tests = {
      {"bg2_single", "one queue, one BG2 code block, rv0, early termination on", true, true,
       test_bg2_single},
      {"bg1_single", "BG1 code blocks, a small one and one at the largest lifting size", true, true,
       test_bg1_single},
      {"qm_all", "every modulation order on both graphs", true, true, test_qm_all},
      {"rv_all", "every rv as a first transmission, and rv0, rv2, rv3, rv1 combined", true, true,
       test_rv_all},
      {"limited_buffer", "Ncb below N, rv3 with E above Ncb and fillers in the window", true, true,
       test_limited_buffer},
      {"multi_cb", "multi-block transport blocks with CRC24A, a CRC16 block, a failing last block",
       true, true, test_multi_cb},
      {"harq_rv0rv2", "rv0 and rv2 combined on single- and multi-block transport blocks", true, true,
       test_harq_rv0rv2},
      {"retx_qm_e", "retransmissions with another Qm and E", true, true, test_retx_qm_e},
      {"malformed", "every descriptor check among good descriptors", true, true, test_malformed},
      {"flush", "a queue flushed with jobs in flight while another queue runs", true, true, test_flush},
      {"flush_busy", "a flush while the queue decodes in both engines with a HARQ prefetch pending",
       true, true, test_flush_busy},
      {"reset_traffic", "reset in mid-traffic and an access in the first cycle after it", true, true,
       test_reset_traffic},
      {"cpl_ring_full", "one queue's completion ring left full while another queue runs", true,
       true, test_cpl_ring_full},
      {"harq_quota", "a retransmission needing more pages than its quota", true, true,
       test_harq_quota},
      {"harq_written_pages", "rv0, rv3, rv2 after the pages served another queue", true, true,
       test_harq_written_pages},
      {"harq_mid_malformed", "a malformed block inside a retransmitted transport block", true, true,
       test_harq_mid_malformed},
      {"fe_flood", "a queue flooding long front-end jobs while seven others take their share", true,
       true, test_fe_flood},
      {"iteration_cycles", "cycles per iteration with early termination off", true, true,
       test_iteration_cycles},
      {"registers", "reset values, error responses and byte strobes", true, true, test_registers},
      {"irq", "interrupt coalescing by count and by timer", true, true, test_irq},
      {"random", "pseudo-random jobs on four queues", true, true, test_random},
      {"axi_err_desc", "error response on a descriptor fetch", true, false, test_axi_err_desc},
      {"axi_err_llr", "error response on an LLR fetch", true, false, test_axi_err_llr},
      {"axi_err_out", "error response on an output write", true, false, test_axi_err_out},
      {"axi_err_cpl", "error response on a completion write", true, false, test_axi_err_cpl},
      {"axi_err_harq", "error responses on HARQ reads and writes", true, false, test_axi_err_harq},
      {"in_interleave", "code blocks streamed back to back and interleaved across queues", false,
       true, test_in_interleave},
      {"in_late_beats", "beats of slots not posted and of an earlier generation", false, true,
       test_in_late_beats},
      {"in_share", "E above the share, a share overrun, LLR counts off E", false, true,
       test_in_share},
      {"in_retired_beats", "late beats of malformed jobs retired before them, then the next job of each slot",
       false, true, test_in_retired_beats},
      {"pool_full16", "16 queues each holding a full-size BG1 rate-1/3 block in the pool", false,
       true, test_pool_full16},
  };
  add_cover_tests(tests);
  for (const TestCase& test : spec_tests()) {
    tests.push_back(test);
  }
  for (const TestCase& test : sched_tests()) {
    tests.push_back(test);
  }
  for (const TestCase& test : reverse_tests()) {
    tests.push_back(test);
  }
  for (const TestCase& test : flush_flag_tests()) {
    tests.push_back(test);
  }
  for (const TestCase& test : harq_free_tests()) {
    tests.push_back(test);
  }
  for (const TestCase& test : share_tests()) {
    tests.push_back(test);
  }
  for (const TestCase& test : deep_tests()) {
    tests.push_back(test);
  }
  for (const TestCase& test : defect_tests()) {
    tests.push_back(test);
  }
  for (const TestCase& test : stream_edge_tests()) {
    tests.push_back(test);
  }
  for (const TestCase& test : config_write_tests()) {
    tests.push_back(test);
  }
  return tests;
}

}  // namespace

std::vector<TestCase>& test_registry() {
  static std::vector<TestCase> tests = build_registry();
  return tests;
}

const TestCase* find_test(const std::string& name) {
  for (const TestCase& test : test_registry()) {
    if (test.name == name) {
      return &test;
    }
  }
  return nullptr;
}

}  // namespace gdr_tb
