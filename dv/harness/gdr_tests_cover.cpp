#include <algorithm>
#include <cstdio>
#include <string>

#include "gdr_regs.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

Transmission tx_rate(const TransportBlock& tb, double rate, int qm, int rv = 0,
                     double snr_db = 100.0) {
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

uint32_t cpl_pi(Env& env, int queue) {
  return env.read_reg(GDR_REG_Q_CPL_PI(static_cast<uint32_t>(queue))) & 0xffffu;
}

bool irq_high(Env& env, int queue) { return ((env.sim().dut().irq >> queue) & 1u) != 0; }

// host LLRs over the whole 8-bit range, most of them beyond the 6-bit channel range
void test_llr_range(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  JobFields fields;
  fields.harq_en = false;
  for (int graph = 1; graph <= 2; graph++) {
    const TransportBlock& tb = bench.new_tb(graph, graph == 1 ? 1200 : 400);
    Job job = bench.make_job(0, tb, 0, tx_rate(tb, 0.6, 2), fields);
    for (int8_t& llr : job.llrs) {
      const int sign = llr < 0 ? -1 : 1;
      int magnitude = static_cast<int>(bench.rng.uniform(0, 128));
      if (sign > 0) {
        magnitude = std::min(magnitude, 127);
      }
      llr = static_cast<int8_t>(sign * magnitude);
    }
    job.llrs[0] = static_cast<int8_t>(job.llrs[0] < 0 ? -128 : 127);
    job.llrs[1] = static_cast<int8_t>(job.llrs[1] < 0 ? -32 : 32);
    env.submit(job);
  }
  bench.finish();
}

// the age counter held at its limit: a timer of 65,535, a timer that is off, and the
// timer of every other queue
void test_irq_timer_limit(TestBench& bench) {
  Env& env = bench.env;
  Sim& sim = env.sim();
  env.start();
  constexpr int kLongTimer = 0xffff;
  auto short_timer = [](int queue) { return 200 + 20 * queue; };
  for (int queue = 0; queue < kQueues; queue++) {
    QueueSetup setup;
    setup.irq_count = 0;
    setup.irq_timer = queue == 0 ? kLongTimer : queue == 1 ? 0 : short_timer(queue);
    env.setup_queue(queue, setup);
    env.pause_completions(queue, true);
  }
  JobFields fields;
  fields.harq_en = false;
  const TransportBlock& tb = bench.new_tb(2, 160);

  // one read gives the bound on how late a completion is seen
  const uint64_t before_read = sim.cycle();
  cpl_pi(env, 0);
  const uint64_t read_cycles = sim.cycle() - before_read + 1;

  env.submit(bench.make_job(0, tb, 0, tx_rate(tb, 0.5, 2), fields));
  env.submit(bench.make_job(1, tb, 0, tx_rate(tb, 0.5, 2), fields));
  sim.wait_until([&] { return cpl_pi(env, 0) == 1; }, 200000, "completion on queue 0");
  const uint64_t seen = sim.cycle();
  sim.wait_until([&] { return cpl_pi(env, 1) == 1; }, 200000, "completion on queue 1");

  for (int queue = 2; queue < kQueues; queue++) {
    env.submit(bench.make_job(queue, tb, 0, tx_rate(tb, 0.5, 2), fields));
    sim.wait_until([&] { return cpl_pi(env, queue) == 1; }, 200000,
                   "completion on queue " + std::to_string(queue));
    const uint64_t written = sim.cycle();
    sim.wait_until([&] { return irq_high(env, queue); },
                   static_cast<uint64_t>(short_timer(queue)) + 16,
                   "timer interrupt of queue " + std::to_string(queue));
    require(bench, sim.cycle() + read_cycles >= written + static_cast<uint64_t>(short_timer(queue)),
            "timer interrupt of queue " + std::to_string(queue) + " before its timer");
  }

  const uint64_t quiet_until = seen + kLongTimer - read_cycles - 1;
  while (sim.cycle() < quiet_until) {
    require(bench, !irq_high(env, 0), "timer interrupt of queue 0 before 65,535 cycles");
    require(bench, !irq_high(env, 1), "interrupt of queue 1 with count and timer off");
    sim.step(1);
  }
  sim.wait_until([&] { return irq_high(env, 0); }, read_cycles + 16,
                 "timer interrupt of queue 0 after 65,535 cycles");
  sim.step(4096);
  require(bench, !irq_high(env, 1), "interrupt of queue 1 with count and timer off");
  require(bench, irq_high(env, 0), "interrupt of queue 0 fell with its entry unconsumed");

  for (int queue = 0; queue < kQueues; queue++) {
    env.pause_completions(queue, false);
  }
  bench.finish();
}

// one code block of each graph in each of the eight lifting-size sets
void test_zc_sets(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  constexpr int kSetSizes[8] = {256, 192, 160, 224, 288, 352, 208, 240};
  JobFields fields;
  for (int set = 0; set < 8; set++) {
    for (int graph = 1; graph <= 2; graph++) {
      const TransportBlock& tb = bench.tb_for_zc(graph, kSetSizes[set]);
      require(bench, gdr::lifting_set_index(tb.seg.zc) == set,
              "no transport block of BG" + std::to_string(graph) + " in lifting-size set " +
                  std::to_string(set));
      fields.harq_proc = set;
      bench.post_tb(graph - 1, tb, tx_rate(tb, 0.5, 4, 0, 12.0), fields);
    }
  }
  bench.finish();
}

// ring sizes programmed above 2^16 act as 2^16 (look-aside) or are ignored (inline)
void test_ring_log2(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  QueueSetup large;
  large.desc_log2 = 31;
  large.cpl_log2 = 20;
  env.setup_queue(0, large);
  QueueSetup normal;
  normal.desc_log2 = 17;
  normal.cpl_log2 = 16;
  env.setup_queue(1, normal);
  if (!env.look_aside()) {
    env.write_reg(GDR_REG_Q_RING_CFG(0), GDR_Q_RING_CFG(31u, 20u));
  }
  const uint32_t ring_cfg = env.read_reg(GDR_REG_Q_RING_CFG(0));
  require(bench, ring_cfg == GDR_Q_RING_CFG(31u, 20u), "Q_RING_CFG reads back another value");
  JobFields fields;
  fields.harq_en = false;
  for (int round = 0; round < 40; round++) {
    const TransportBlock& tb = bench.new_tb(2, 200 + 8 * (round % 5));
    env.submit(bench.make_job(round % 2, tb, 0, tx_rate(tb, 0.5, 2), fields));
  }
  bench.finish();
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%x", value);
  return text;
}

// every read-write register with full and single-byte strobes, writes to read-only
// registers, and event registers written without both low strobes
void test_register_map(TestBench& bench) {
  Env& env = bench.env;
  Sim& sim = env.sim();
  env.start();
  struct Field {
    uint32_t addr;
    uint32_t mask;
  };
  std::vector<Field> fields = {
      {GDR_REG_QUANTUM, 0xfffffu},
      {GDR_REG_FE_QUANTUM, 0xfffffu},
      {GDR_REG_HARQ_BASE_LO, 0xffffffe0u},
      {GDR_REG_HARQ_BASE_HI, 0xffffffffu},
      {GDR_REG_HARQ_PAGES, 0x3fffu},
  };
  for (uint32_t q : {0u, 6u, 15u}) {
    fields.push_back({GDR_REG_Q_WEIGHT(q), 0xffu});
    fields.push_back({GDR_REG_Q_HARQ_QUOTA(q), 0x3fffu});
    fields.push_back({GDR_REG_Q_POOL_SHARE(q), 0x3ffu});
    fields.push_back({GDR_REG_Q_SLOT_LIMIT(q), 0x3fu});
    fields.push_back({GDR_REG_Q_ITER_CAP(q), 0x1fu});
    fields.push_back({GDR_REG_Q_RING_CFG(q), 0x1f1fu});
    fields.push_back({GDR_REG_Q_DESC_BASE_LO(q), 0xffffffc0u});
    fields.push_back({GDR_REG_Q_DESC_BASE_HI(q), 0xffffffffu});
    fields.push_back({GDR_REG_Q_CPL_BASE_LO(q), 0xffffffe0u});
    fields.push_back({GDR_REG_Q_CPL_BASE_HI(q), 0xffffffffu});
    fields.push_back({GDR_REG_Q_IRQ_CFG(q), 0xffff00ffu});
    fields.push_back({GDR_REG_E_IRQ_EN(q), 0xfu});
  }

  auto probe = [&](const Field& field) {
    const std::string name = hex(field.addr);
    const uint32_t saved = env.read_reg(field.addr);
    RegAccess access = env.regs().write(field.addr, 0xffffffffu);
    require(bench, !access.error, "write to " + name + " answered with an error");
    require(bench, env.read_reg(field.addr) == field.mask,
            name + " reads " + hex(env.read_reg(field.addr)) + " after all ones, expected " +
                hex(field.mask));
    uint32_t expected = field.mask;
    for (uint32_t byte = 0; byte < 4; byte++) {
      const uint32_t pattern = 0x5a3c96c3u ^ (0x01010101u * (byte + 1));
      const uint32_t lanes = 0xffu << (8 * byte);
      env.regs().write(field.addr, pattern, 1u << byte);
      expected = ((expected & ~lanes) | (pattern & lanes)) & field.mask;
      const uint32_t seen = env.read_reg(field.addr);
      require(bench, seen == expected,
              name + " reads " + hex(seen) + " after a write of byte " + std::to_string(byte) +
                  ", expected " + hex(expected));
    }
    env.regs().write(field.addr, saved);
  };
  for (const Field& field : fields) {
    probe(field);
  }

  // read-only registers ignore writes and answer OKAY
  std::vector<uint32_t> read_only = {GDR_REG_ID, GDR_REG_CAPS, GDR_REG_STATUS, GDR_REG_IRQ_STATUS,
                                     GDR_REG_DROP_COUNT, GDR_REG_FREE_PAGES, GDR_REG_ERR_SUMMARY};
  for (uint32_t q : {0u, 15u}) {
    for (uint32_t addr : {GDR_REG_Q_DESC_CI(q), GDR_REG_Q_CPL_PI(q), GDR_REG_S_COMPLETED(q),
                          GDR_REG_S_ERRORS(q), GDR_REG_S_HARQ_NOT_STORED(q), GDR_REG_S_CYCLES(q)}) {
      read_only.push_back(addr);
    }
  }
  for (uint32_t addr : read_only) {
    const uint32_t before = env.read_reg(addr);
    const RegAccess access = env.regs().write(addr, ~before);
    require(bench, !access.error, "write to read-only " + hex(addr) + " answered with an error");
    require(bench, env.read_reg(addr) == before, "write to read-only " + hex(addr) + " changed it");
  }

  // event registers act only with strobes 1 and 0, control registers only with strobe 0
  for (uint32_t q : {0u, 15u}) {
    for (uint32_t strobe : {0x1u, 0x2u, 0xcu}) {
      env.regs().write(GDR_REG_Q_DESC_PI(q), 0x0003u, strobe);
      env.regs().write(GDR_REG_Q_CPL_CI(q), 0x0002u, strobe);
    }
    env.regs().write(GDR_REG_Q_CTRL(q), GDR_Q_CTRL_ENABLE | GDR_Q_CTRL_FLUSH, 0xeu);
    sim.step(8);
    require(bench, env.read_reg(GDR_REG_Q_DESC_PI(q)) == 0, "Q_DESC_PI moved without strobes 1 and 0");
    require(bench, env.read_reg(GDR_REG_Q_CPL_CI(q)) == 0, "Q_CPL_CI moved without strobes 1 and 0");
    require(bench, env.read_reg(GDR_REG_Q_CTRL(q)) == 0, "Q_CTRL acted without strobe 0");
  }
  env.regs().write(GDR_REG_CTRL, GDR_CTRL_FLUSH_ALL, 0xeu);
  sim.step(64);
  require(bench, env.read_reg(GDR_REG_STATUS) == 0, "CTRL acted without strobe 0");

  // a flush of every queue while all are idle
  env.regs().write(GDR_REG_CTRL, GDR_CTRL_FLUSH_ALL, 0x1u);
  sim.wait_until([&] { return env.read_reg(GDR_REG_STATUS) == 0xffff0000u; }, 20000,
                 "flush done on every queue after a write of CTRL");

  JobFields job_fields;
  job_fields.harq_en = false;
  env.setup_queue(15, QueueSetup());
  const TransportBlock& tb = bench.new_tb(2, 240);
  env.submit(bench.make_job(15, tb, 0, tx_rate(tb, 0.5, 2), job_fields));
  env.wait_idle(400000, "the job of queue 15");

  bench.finish();
}

// a weight of zero counts as one: served, and drained after a weight-4 queue
void test_weight_zero(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  const int weights[] = {0, 4};
  for (int queue = 0; queue < 2; queue++) {
    QueueSetup setup;
    setup.weight = weights[queue];
    env.setup_queue(queue, setup);
  }
  JobFields fields;
  fields.et_en = false;
  fields.iter_limit = 4;
  fields.harq_en = false;
  const TransportBlock& tb = bench.tb_for_zc(1, 96, 1);
  std::vector<std::vector<int>> ids(2);
  for (int round = 0; round < 6; round++) {
    for (int queue = 0; queue < 2; queue++) {
      ids[static_cast<size_t>(queue)].push_back(
          env.submit(bench.make_job(queue, tb, 0, tx_rate(tb, 0.5, 2, 0, 2.0), fields), false));
    }
  }
  env.doorbell(0);
  env.doorbell(1);
  bench.finish();

  auto last = [&](int queue) { return env.job(ids[static_cast<size_t>(queue)].back()).completed; };
  require(bench, last(1) < last(0), "queue 1 with weight 4 did not drain before the weight-0 queue");
}

}  // namespace

void add_cover_tests(std::vector<TestCase>& tests) {
  tests.push_back({"llr_range", "host LLRs over the whole 8-bit range", true, true, test_llr_range});
  tests.push_back({"irq_timer_limit", "interrupt timer at 65,535, off, and on every queue", true,
                   true, test_irq_timer_limit});
  tests.push_back({"zc_sets", "both graphs in every lifting-size set", true, true, test_zc_sets});
  tests.push_back({"ring_log2", "ring sizes programmed above 2^16", true, true, test_ring_log2});
  tests.push_back({"register_map", "every read-write register with each byte strobe", true, true,
                   test_register_map});
  tests.push_back({"weight_zero", "a weight-0 queue against a weight-4 queue", true, true,
                   test_weight_zero});
}

}  // namespace gdr_tb
