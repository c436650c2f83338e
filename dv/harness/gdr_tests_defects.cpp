#include <algorithm>
#include <string>
#include <vector>

#include "gdr_regs.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

Transmission transmission(const TransportBlock& tb, double rate, int qm, double snr_db) {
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

std::string status_text(const Job& job) {
  return "queue " + std::to_string(job.queue) + " ring index " + std::to_string(job.ring_index) +
         " completed with status " + std::to_string(job.cpl.status);
}

// inline build: beats of fewer than 32 LLRs ahead of the last beat of a job
void test_in_short_beats(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  for (int q = 0; q < 4; q++) {
    QueueSetup setup;
    setup.pool_share = 64;
    env.setup_queue(q, setup);
  }

  // BG1 Zc 10 block sent as 16 LLRs, 14 beats of 32, then 8 with TLAST
  const TransportBlock& small = bench.tb_for_zc(1, 10, 1);
  require(bench, small.seg.zc == 10, "no BG1 transport block of lifting size 10");
  Transmission tx;
  tx.qm = 8;
  tx.e = 472;
  tx.ncb = 660;
  JobFields fields;
  fields.harq_en = false;
  fields.et_en = true;
  fields.iter_limit = 3;
  Job directed = bench.make_job(0, small, 0, tx, fields);
  directed.stream = false;
  const int id = env.submit(directed);
  StreamJob stream;
  stream.job = id;
  stream.tuser = llr_tuser(0, env.job(id).ring_index % kInlineRing, env.job(id).desc.generation);
  stream.llrs = env.job(id).llrs;
  stream.beat_llrs.assign(16, kBeatLlrs);
  stream.beat_llrs.front() = 16;
  stream.beat_llrs.back() = 8;
  // a slot is posted from the second cycle after its doorbell
  stream.start_at = env.job(id).doorbell + 2;
  env.llr()->add(stream);
  wait_jobs(bench, {id});
  require(bench, env.job(id).cpl.status == gdr::kStOk, "the directed block " + status_text(env.job(id)));

  // jobs of four queues interleaved beat by beat, 1 to 32 LLRs a beat
  env.llr()->interleave = true;
  env.llr()->split_max = kBeatLlrs;
  env.stream_delay_max = 0;
  const std::vector<int> single_zc = {10, 24, 64, 128};
  for (int round = 0; round < 3; round++) {
    for (int q = 0; q < 4; q++) {
      const int cbs = (q + round) % 3 == 0 ? 2 : 1;
      const int zc = cbs > 1 ? 384 : bench.rng.pick(single_zc);
      const TransportBlock& tb = bench.tb_for_zc(q % 2 != 0 ? 2 : 1, zc, cbs);
      JobFields mixed;
      mixed.harq_proc = round;
      mixed.iter_limit = bench.rng.uniform(2, 8);
      const int qm = bench.rng.pick(std::vector<int>{2, 4, 6, 8});
      const double rate = (cbs > 1 ? 0.6 : 0.4) + 0.3 * bench.rng.real();
      bench.post_tb(q, tb, transmission(tb, rate, qm, 3.0 * qm), mixed);
    }
  }
  bench.finish();
}

// look-aside build: one failing beat of a descriptor burst marks that
// descriptor alone
void test_axi_err_desc_beat(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  const uint64_t ring = env.host()->region("descriptor rings")->lo;
  JobFields fields;
  fields.harq_en = false;

  // both halves of the first and of middle descriptors, and the last beat
  const int failing[] = {0, 1, 3, 4, 7, 2};
  int position = 0;
  for (int beat : failing) {
    env.host()->clear_errors();
    ErrorRule rule;
    rule.beat = true;
    rule.lo = ring + 64u * static_cast<uint64_t>(position) + 32u * static_cast<uint64_t>(beat);
    rule.hi = rule.lo + 32;
    rule.count = 1;
    rule.resp = position == 0 || bench.rng.chance(0.5) ? kRespSlvErr : kRespDecErr;
    ErrorRule& added = env.host()->add_error(rule);

    std::vector<int> ids;
    for (int i = 0; i < 4; i++) {
      const TransportBlock& tb = bench.new_tb(2, 240 + 8 * i);
      ids.push_back(env.submit(bench.make_job(0, tb, 0, transmission(tb, 0.5, 2, 100.0), fields), false));
    }
    env.doorbell(0);
    wait_jobs(bench, ids);

    require(bench, added.hits == 1, "the error response on descriptor beat " + std::to_string(beat) +
                                        " was not given");
    for (int i = 0; i < 4; i++) {
      const int want = i == beat / 2 ? gdr::kStErrDescBus : gdr::kStOk;
      require(bench, env.job(ids[static_cast<size_t>(i)]).cpl.status == want,
              "with beat " + std::to_string(beat) + " of the burst failing, " +
                  status_text(env.job(ids[static_cast<size_t>(i)])) + ", expected " + std::to_string(want));
    }
    const uint32_t status = env.read_reg(GDR_REG_E_STATUS(0));
    require(bench, status == GDR_E_DESC_RD,
            "E_STATUS of queue 0 reads " + hex(status) + " after a failed descriptor beat");
    env.write_reg(GDR_REG_E_STATUS(0), status);
    position += 4;
  }
  bench.finish();
  require(bench, env.read_reg(GDR_REG_E_STATUS(0)) == 0, "E_STATUS of queue 0 set without an error");
}

// look-aside build: completion rings of one and two entries over many laps
void test_cpl_ring_one(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  const int sizes[] = {0, 1, 0};
  for (int q = 1; q <= 3; q++) {
    QueueSetup setup;
    setup.cpl_log2 = sizes[q - 1];
    setup.desc_log2 = q == 3 ? 2 : 5;
    env.setup_queue(q, setup);
  }
  require(bench, env.read_reg(GDR_REG_Q_RING_CFG(1)) == 0x0005u,
          "Q_RING_CFG of queue 1 reads " + hex(env.read_reg(GDR_REG_Q_RING_CFG(1))));
  JobFields fields;
  fields.harq_en = false;

  // one job written, read and consumed before the next is posted
  const TransportBlock& first = bench.new_tb(2, 200);
  const int head = env.submit(bench.make_job(1, first, 0, transmission(first, 0.5, 2, 100.0), fields));
  wait_jobs(bench, {head});
  require(bench, (env.read_reg(GDR_REG_Q_CPL_CI(1)) & 0xffffu) == 1u, "Q_CPL_CI of queue 1 is not 1");
  const TransportBlock& second = bench.new_tb(2, 208);
  wait_jobs(bench, {env.submit(bench.make_job(1, second, 0, transmission(second, 0.5, 2, 100.0), fields))});

  // batches of one to five jobs on every queue, at most a descriptor ring, because the
  // doorbell of a batch is rung only after its last descriptor is written
  for (int lap = 0; lap < 8; lap++) {
    for (int q = 1; q <= 3; q++) {
      const int count = bench.rng.uniform(1, q == 3 ? 4 : 5);
      for (int i = 0; i < count; i++) {
        const TransportBlock& tb = bench.new_tb(2, 200 + 8 * bench.rng.uniform(0, 10));
        env.submit(bench.make_job(q, tb, 0, transmission(tb, 0.5, 2, 100.0), fields), i + 1 == count);
      }
    }
    env.step(static_cast<uint64_t>(bench.rng.uniform(0, 2000)));
  }
  bench.finish();
  for (int q = 1; q <= 3; q++) {
    const uint32_t pi = env.read_reg(GDR_REG_Q_CPL_PI(static_cast<uint32_t>(q))) & 0xffffu;
    require(bench, pi == env.totals(q).completed,
            "Q_CPL_PI of queue " + std::to_string(q) + " reads " + std::to_string(pi) + " after " +
                std::to_string(env.totals(q).completed) + " completions");
    require(bench, env.totals(q).ok == env.totals(q).completed,
            "a job of queue " + std::to_string(q) + " did not complete OK");
  }
}

// quantum register value: a cut of the stored one, large, small, below the
// minimum, or any
uint32_t random_quantum(Rng& rng, uint32_t stored) {
  if (stored > 1024 && rng.chance(0.5)) {
    return stored - static_cast<uint32_t>(rng.uniform(1, static_cast<int>(stored)));
  }
  const int kind = rng.uniform(0, 9);
  if (kind < 4) {
    return static_cast<uint32_t>(rng.uniform(700000, 0xfffff));
  }
  if (kind < 7) {
    return static_cast<uint32_t>(rng.uniform(1024, 40000));
  }
  if (kind < 8) {
    return static_cast<uint32_t>(rng.uniform(0, 1023));
  }
  return static_cast<uint32_t>(rng.uniform(0, 0xfffff));
}

// QUANTUM, FE_QUANTUM and the weights rewritten, with large cuts, while four
// queues dispatch short decodes
void test_quantum_cut(TestBench& bench) {
  Env& env = bench.env;
  Rng& rng = bench.rng;
  env.start();
  const int queues = 4;
  for (int q = 0; q < queues; q++) {
    QueueSetup setup;
    setup.weight = rng.uniform(1, 4);
    setup.slot_limit = 8;
    env.setup_queue(q, setup);
  }
  const TransportBlock& tb = bench.tb_for_zc(2, 16, 1);
  const Transmission tx = transmission(tb, 0.5, 2, 100.0);
  JobFields fields;
  fields.harq_en = false;
  fields.et_en = false;
  const int depth = 6;
  std::vector<std::vector<int>> posted(static_cast<size_t>(queues));
  auto top_up = [&] {
    for (int q = 0; q < queues; q++) {
      std::vector<int>& ids = posted[static_cast<size_t>(q)];
      int open = 0;
      for (int id : ids) {
        open += env.job(id).done ? 0 : 1;
      }
      for (; open < depth; open++) {
        fields.iter_limit = rng.uniform(1, 3);
        ids.push_back(env.submit(bench.make_job(q, tb, 0, tx, fields)));
      }
    }
  };
  uint32_t quantum = 1024;
  uint32_t fe_quantum = 1024;
  auto write_quantum = [&](uint32_t addr, uint32_t value) {
    env.write_reg(addr, value);
    (addr == GDR_REG_QUANTUM ? quantum : fe_quantum) = std::max<uint32_t>(value, 1024u);
    if (rng.chance(0.2)) {
      const uint32_t stored = env.read_reg(addr) & 0xfffffu;
      require(bench, stored == std::max<uint32_t>(value, 1024u),
              "quantum register " + hex(addr) + " reads " + std::to_string(stored) + " after a write of " +
                  std::to_string(value));
    }
  };

  // two cuts of QUANTUM, then random writes at random cycles
  const uint32_t cuts[][2] = {{1016809, 963638}, {927338, 316068}};
  for (const auto& cut : cuts) {
    top_up();
    write_quantum(GDR_REG_QUANTUM, cut[0]);
    for (int i = 0; i < 8; i++) {
      top_up();
      env.step(static_cast<uint64_t>(rng.uniform(20, 300)));
    }
    write_quantum(GDR_REG_QUANTUM, cut[1]);
  }
  const uint64_t end = env.sim().cycle() + 400000;
  for (int write = 0; write < 3000 && env.sim().cycle() < end; write++) {
    top_up();
    env.step(static_cast<uint64_t>(rng.uniform(0, 80)));
    const int kind = rng.uniform(0, 9);
    if (kind < 5) {
      write_quantum(GDR_REG_QUANTUM, random_quantum(rng, quantum));
    } else if (kind < 8) {
      write_quantum(GDR_REG_FE_QUANTUM, random_quantum(rng, fe_quantum));
    } else {
      env.set_weight(rng.uniform(0, queues - 1), rng.uniform(0, 255));
    }
  }
  bench.finish(20000000);
  for (int q = 0; q < queues; q++) {
    require(bench, env.totals(q).ok == posted[static_cast<size_t>(q)].size(),
            "a job of queue " + std::to_string(q) + " did not complete OK");
  }
}

}  // namespace

std::vector<TestCase> defect_tests() {
  return {
      {"in_short_beats", "beats of 1 to 32 LLRs ahead of each job's last beat, interleaved over four queues",
       false, true, test_in_short_beats},
      {"axi_err_desc_beat", "an error response on one beat of a four-descriptor burst", true, false,
       test_axi_err_desc_beat},
      {"cpl_ring_one", "completion rings of one and two entries over many laps", true, false,
       test_cpl_ring_one},
      {"quantum_cut", "QUANTUM, FE_QUANTUM and weights rewritten at random during short decodes", true, true,
       test_quantum_cut},
  };
}

}  // namespace gdr_tb
