#include <cstdio>
#include <string>
#include <vector>

#include "gdr_regs.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

constexpr uint32_t kAllOnes = 0xffffffffu;

void expect(Env& env, bool condition, const std::string& what) {
  if (!condition) {
    env.sim().fail(what);
  }
}

Transmission transmission(const TransportBlock& tb, double rate, int qm, int rv, double snr_db) {
  Transmission tx;
  tx.rv = rv;
  tx.qm = qm;
  tx.e = e_for_rate(tb, rate, qm);
  tx.snr_db = snr_db;
  return tx;
}

void wait_done(Env& env, int id, uint64_t timeout = 2000000) {
  const uint64_t limit = env.sim().cycle() + timeout;
  while (!env.job(id).done) {
    if (env.sim().cycle() >= limit) {
      env.sim().fail("job " + std::to_string(id) + " did not complete");
      return;
    }
    env.step(16);
  }
}

bool irq_line(Env& env, int queue) {
  return ((env.sim().dut().irq >> queue) & 1u) != 0;
}

// steps until the interrupt of the queue reaches level, at most cycles
bool irq_within(Env& env, int queue, bool level, int cycles) {
  for (int i = 0; i <= cycles; i++) {
    if (irq_line(env, queue) == level) {
      return true;
    }
    env.sim().step();
  }
  return false;
}

uint32_t queue_reg(uint32_t offset, int queue) {
  return GDR_REG_QUEUE(static_cast<uint32_t>(queue)) + offset;
}

struct RegValue {
  uint32_t addr;
  uint32_t value;
  std::string name;
};

// every mapped register at its reset value, all 32 bits, because bits not
// listed read as zero
std::vector<RegValue> reset_table(const Env& env) {
  const bool la = env.look_aside();
  const uint32_t caps = static_cast<uint32_t>(env.lanes()) | (la ? 0u : 1u << 16) |
                        (GDR_NUM_QUEUES << 24);
  std::vector<RegValue> table = {
      {GDR_REG_ID, GDR_ID_VALUE, "ID"},
      {GDR_REG_CAPS, caps, "CAPS"},
      {GDR_REG_CTRL, 0, "CTRL"},
      {GDR_REG_STATUS, 0, "STATUS"},
      {GDR_REG_QUANTUM, 1024, "QUANTUM"},
      {GDR_REG_FE_QUANTUM, 1024, "FE_QUANTUM"},
      {GDR_REG_HARQ_BASE_LO, 0, "HARQ_BASE_LO"},
      {GDR_REG_HARQ_BASE_HI, 0, "HARQ_BASE_HI"},
      {GDR_REG_HARQ_PAGES, 0, "HARQ_PAGES"},
      {GDR_REG_IRQ_STATUS, 0, "IRQ_STATUS"},
      {GDR_REG_DROP_COUNT, 0, "DROP_COUNT"},
      // the usable page count is the smaller of HARQ_PAGES and the storage
      {GDR_REG_FREE_PAGES, la ? 0u : 1024u, "FREE_PAGES"},
      {GDR_REG_ERR_SUMMARY, 0, "ERR_SUMMARY"},
  };
  for (uint32_t q = 0; q < GDR_NUM_QUEUES; q++) {
    const std::string suffix = "(" + std::to_string(q) + ")";
    const std::vector<RegValue> queue = {
        {GDR_REG_Q_CTRL(q), 0, "Q_CTRL"},
        {GDR_REG_Q_WEIGHT(q), 1, "Q_WEIGHT"},
        {GDR_REG_Q_HARQ_QUOTA(q), 0, "Q_HARQ_QUOTA"},
        {GDR_REG_Q_POOL_SHARE(q), 32, "Q_POOL_SHARE"},
        {GDR_REG_Q_SLOT_LIMIT(q), 4, "Q_SLOT_LIMIT"},
        {GDR_REG_Q_ITER_CAP(q), 31, "Q_ITER_CAP"},
        {GDR_REG_Q_DESC_PI(q), 0, "Q_DESC_PI"},
        {GDR_REG_Q_DESC_CI(q), 0, "Q_DESC_CI"},
        {GDR_REG_Q_CPL_PI(q), 0, "Q_CPL_PI"},
        {GDR_REG_Q_CPL_CI(q), 0, "Q_CPL_CI"},
        {GDR_REG_Q_RING_CFG(q), 0x0505, "Q_RING_CFG"},
        {GDR_REG_Q_DESC_BASE_LO(q), 0, "Q_DESC_BASE_LO"},
        {GDR_REG_Q_DESC_BASE_HI(q), 0, "Q_DESC_BASE_HI"},
        {GDR_REG_Q_CPL_BASE_LO(q), 0, "Q_CPL_BASE_LO"},
        {GDR_REG_Q_CPL_BASE_HI(q), 0, "Q_CPL_BASE_HI"},
        {GDR_REG_Q_IRQ_CFG(q), 1, "Q_IRQ_CFG"},
        {GDR_REG_S_COMPLETED(q), 0, "S_COMPLETED"},
        {GDR_REG_S_ERRORS(q), 0, "S_ERRORS"},
        {GDR_REG_S_HARQ_NOT_STORED(q), 0, "S_HARQ_NOT_STORED"},
        {GDR_REG_S_CYCLES(q), 0, "S_CYCLES"},
        {GDR_REG_E_STATUS(q), 0, "E_STATUS"},
        {GDR_REG_E_IRQ_EN(q), 0, "E_IRQ_EN"},
    };
    for (RegValue entry : queue) {
      entry.name += suffix;
      table.push_back(entry);
    }
  }
  return table;
}

void check_reset_values(Env& env, const std::string& when) {
  for (const RegValue& entry : reset_table(env)) {
    const RegAccess access = env.regs().read(entry.addr);
    expect(env, !access.error, when + ": read of " + entry.name + " answered with an error");
    expect(env, access.error || access.data == entry.value,
           when + ": " + entry.name + " reads " + hex(access.data) + ", reset value " +
               hex(entry.value));
  }
}

// jobs on two queues with HARQ, so that indices, statistics and pages move
void post_traffic(TestBench& bench, int blocks, int first_proc) {
  JobFields fields;
  for (int i = 0; i < blocks; i++) {
    const TransportBlock& tb = bench.tb_for_zc(i % 2 ? 1 : 2, 96, 1);
    fields.harq_proc = first_proc + i;
    bench.post_tb(i % 2, tb, transmission(tb, 0.6, 2, 0, 3.0), fields);
  }
}

// register map at the ports: reset values of every register after power-up
// and after a reset in mid-traffic, read-only writes, bits that are not
// listed, event strobes and accesses answered with an error
void test_spec_registers(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  // a reset without the identity step leaves every register at its reset value
  env.reset_in_traffic(8);
  check_reset_values(env, "after reset");

  // read-only registers ignore writes and answer OKAY
  std::vector<RegValue> read_only = {
      {GDR_REG_ID, 0, "ID"},
      {GDR_REG_CAPS, 0, "CAPS"},
      {GDR_REG_STATUS, 0, "STATUS"},
      {GDR_REG_IRQ_STATUS, 0, "IRQ_STATUS"},
      {GDR_REG_DROP_COUNT, 0, "DROP_COUNT"},
      {GDR_REG_FREE_PAGES, 0, "FREE_PAGES"},
      {GDR_REG_ERR_SUMMARY, 0, "ERR_SUMMARY"},
      {GDR_REG_Q_DESC_CI(2), 0, "Q_DESC_CI(2)"},
      {GDR_REG_Q_CPL_PI(2), 0, "Q_CPL_PI(2)"},
      {GDR_REG_S_COMPLETED(2), 0, "S_COMPLETED(2)"},
      {GDR_REG_S_ERRORS(2), 0, "S_ERRORS(2)"},
      {GDR_REG_S_HARQ_NOT_STORED(2), 0, "S_HARQ_NOT_STORED(2)"},
      {GDR_REG_S_CYCLES(2), 0, "S_CYCLES(2)"},
  };
  for (RegValue& entry : read_only) {
    entry.value = env.read_reg(entry.addr);
    const RegAccess write = env.regs().write(entry.addr, kAllOnes);
    expect(env, !write.error, "write to read-only " + entry.name + " answered with an error");
    expect(env, env.read_reg(entry.addr) == entry.value, "write to read-only " + entry.name +
                                                             " changed it to " +
                                                             hex(env.read_reg(entry.addr)));
  }
  const RegAccess ctrl = env.regs().read(GDR_REG_CTRL);
  expect(env, !ctrl.error && ctrl.data == 0, "CTRL does not read as zero");

  // read-write registers keep their listed bits only
  const std::vector<RegValue> fields = {
      {GDR_REG_QUANTUM, 0x000fffffu, "QUANTUM"},
      {GDR_REG_FE_QUANTUM, 0x000fffffu, "FE_QUANTUM"},
      {GDR_REG_HARQ_BASE_LO, 0xffffffe0u, "HARQ_BASE_LO"},
      {GDR_REG_HARQ_BASE_HI, kAllOnes, "HARQ_BASE_HI"},
      {GDR_REG_HARQ_PAGES, 0x3fffu, "HARQ_PAGES"},
      {GDR_REG_Q_WEIGHT(4), 0xffu, "Q_WEIGHT(4)"},
      {GDR_REG_Q_HARQ_QUOTA(4), 0x3fffu, "Q_HARQ_QUOTA(4)"},
      {GDR_REG_Q_POOL_SHARE(4), 0x3ffu, "Q_POOL_SHARE(4)"},
      {GDR_REG_Q_SLOT_LIMIT(4), 0x3fu, "Q_SLOT_LIMIT(4)"},
      {GDR_REG_Q_ITER_CAP(4), 0x1fu, "Q_ITER_CAP(4)"},
      {GDR_REG_Q_RING_CFG(4), 0x1f1fu, "Q_RING_CFG(4)"},
      {GDR_REG_Q_DESC_BASE_LO(4), 0xffffffc0u, "Q_DESC_BASE_LO(4)"},
      {GDR_REG_Q_DESC_BASE_HI(4), kAllOnes, "Q_DESC_BASE_HI(4)"},
      {GDR_REG_Q_CPL_BASE_LO(4), 0xffffffe0u, "Q_CPL_BASE_LO(4)"},
      {GDR_REG_Q_CPL_BASE_HI(4), kAllOnes, "Q_CPL_BASE_HI(4)"},
      {GDR_REG_Q_IRQ_CFG(4), 0xffff00ffu, "Q_IRQ_CFG(4)"},
      {GDR_REG_E_IRQ_EN(4), 0xfu, "E_IRQ_EN(4)"},
  };
  for (const RegValue& entry : fields) {
    const RegAccess write = env.regs().write(entry.addr, kAllOnes);
    expect(env, !write.error, "write to " + entry.name + " answered with an error");
    const uint32_t seen = env.read_reg(entry.addr);
    expect(env, seen == entry.value, entry.name + " reads " + hex(seen) + " after all ones, expected " +
                                         hex(entry.value));
  }
  // quantum minimum, applied to the value after the byte lanes are merged
  struct QuantumWrite {
    uint32_t data;
    uint32_t strobe;
    uint32_t expected;
  };
  const std::vector<QuantumWrite> quantum_writes = {
      {16, 0xf, 1024},
      {1023, 0xf, 1024},
      {1024, 0xf, 1024},
      {5000, 0xf, 5000},
      {0xfff00010u, 0xf, 1024},
      {0x00410, 0xf, 0x00410},
      {0x00000, 0x2, 1024},
      {0x00400, 0xf, 0x00400},
      {0x00010, 0x1, 0x00410},
  };
  for (const RegValue& entry : std::vector<RegValue>{{GDR_REG_QUANTUM, 0, "QUANTUM"},
                                                     {GDR_REG_FE_QUANTUM, 0, "FE_QUANTUM"}}) {
    for (const QuantumWrite& write : quantum_writes) {
      const RegAccess access = env.regs().write(entry.addr, write.data, write.strobe);
      expect(env, !access.error, "write to " + entry.name + " answered with an error");
      const uint32_t seen = env.read_reg(entry.addr);
      expect(env, seen == write.expected,
             entry.name + " reads " + hex(seen) + " after writing " + hex(write.data) + " with strobes " +
                 hex(write.strobe) + ", expected " + hex(write.expected));
    }
    env.write_reg(entry.addr, 1024);
  }

  // the usable page count is capped by the storage
  const uint32_t free_pages = env.read_reg(GDR_REG_FREE_PAGES);
  const uint32_t all_pages = env.look_aside() ? 8192u : 1024u;
  expect(env, free_pages == all_pages,
         "FREE_PAGES reads " + std::to_string(free_pages) + " with HARQ_PAGES at its maximum, expected " +
             std::to_string(all_pages));
  // enable written with every other bit but the flush request
  env.write_reg(GDR_REG_Q_CTRL(4), ~GDR_Q_CTRL_FLUSH);
  expect(env, env.read_reg(GDR_REG_Q_CTRL(4)) == GDR_Q_CTRL_ENABLE,
         "Q_CTRL(4) reads " + hex(env.read_reg(GDR_REG_Q_CTRL(4))) + " after writing " +
             hex(~GDR_Q_CTRL_FLUSH));
  env.write_reg(GDR_REG_Q_CTRL(4), 0);

  // doorbell and consumer index act only with strobes 1 and 0 both set
  for (uint32_t strobe : {0x1u, 0x2u, 0xcu, 0xdu}) {
    const RegAccess pi = env.regs().write(GDR_REG_Q_DESC_PI(5), 3, strobe);
    expect(env, !pi.error, "Q_DESC_PI write with strobes " + hex(strobe) + " answered with an error");
    expect(env, env.read_reg(GDR_REG_Q_DESC_PI(5)) == 0,
           "Q_DESC_PI moved on a write with strobes " + hex(strobe));
    env.regs().write(GDR_REG_Q_CPL_CI(5), 3, strobe);
    expect(env, env.read_reg(GDR_REG_Q_CPL_CI(5)) == 0,
           "Q_CPL_CI moved on a write with strobes " + hex(strobe));
  }
  // Q_CTRL and CTRL act on byte 0 only
  env.regs().write(GDR_REG_Q_CTRL(6), GDR_Q_CTRL_ENABLE | GDR_Q_CTRL_FLUSH, 0xe);
  env.regs().write(GDR_REG_CTRL, GDR_CTRL_FLUSH_ALL, 0xe);
  env.sim().step(4);
  expect(env, env.read_reg(GDR_REG_Q_CTRL(6)) == 0,
         "Q_CTRL(6) reads " + hex(env.read_reg(GDR_REG_Q_CTRL(6))) + " after a write without byte 0");
  expect(env, env.read_reg(GDR_REG_STATUS) == 0,
         "STATUS reads " + hex(env.read_reg(GDR_REG_STATUS)) + " after flush writes without byte 0");

  // an unaligned access is answered with an error and changes nothing
  for (uint32_t addr : {GDR_REG_Q_CTRL(7) + 1, GDR_REG_Q_WEIGHT(7) + 2, GDR_REG_E_IRQ_EN(7) + 3}) {
    const RegAccess write = env.regs().write(addr, kAllOnes);
    expect(env, write.error, "unaligned write to " + hex(addr) + " was not answered with an error");
    const RegAccess read = env.regs().read(addr);
    expect(env, read.error, "unaligned read of " + hex(addr) + " was not answered with an error");
  }
  expect(env, env.read_reg(GDR_REG_Q_CTRL(7)) == 0, "an unaligned write changed Q_CTRL(7)");
  expect(env, env.read_reg(GDR_REG_Q_WEIGHT(7)) == 1, "an unaligned write changed Q_WEIGHT(7)");
  expect(env, env.read_reg(GDR_REG_E_IRQ_EN(7)) == 0, "an unaligned write changed E_IRQ_EN(7)");
  expect(env, env.read_reg(GDR_REG_STATUS) == 0, "an unaligned write started a flush");

  // traffic, then a reset in its middle returns every register to reset
  env.reset_in_traffic(8);
  env.identify();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  post_traffic(bench, 6, 0);
  env.wait_idle(4000000, "the first traffic");
  env.check_end();
  post_traffic(bench, 4, 8);
  env.step(static_cast<uint64_t>(bench.rng.uniform(400, 2000)));
  env.reset_in_traffic(4);
  check_reset_values(env, "after a reset in mid-traffic");

  env.identify();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  post_traffic(bench, 4, 0);
  bench.finish();
}

// an error that no completion reports: the E_STATUS bit is sticky, the error
// interrupt follows E_IRQ_EN both ways, and a write of one clears the bit
void test_spec_error_status(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  JobFields fields;
  fields.harq_en = false;
  int queue = 0;
  uint32_t bit = 0;
  if (env.look_aside()) {
    // the first completion write of queue 0 is lost
    queue = 0;
    bit = GDR_E_CPL_WR;
    env.setup_queue(0, QueueSetup());
    Region* rings = env.host()->region("completion rings");
    ErrorRule rule;
    rule.write = true;
    rule.lo = rings->lo;
    rule.hi = rings->hi;
    rule.count = 1;
    env.host()->add_error(rule);
    const TransportBlock& tb = bench.new_tb(2, 240);
    bench.post_tb(0, tb, transmission(tb, 0.5, 2, 0, 5.0), fields);
  } else {
    // a share of two pool pages overrun by three one-page jobs of a disabled queue
    queue = 3;
    bit = GDR_E_POOL_DROP;
    QueueSetup parked;
    parked.pool_share = 2;
    parked.enable = false;
    env.setup_queue(3, parked);
    const TransportBlock& page = bench.new_tb(2, 960);
    Transmission one_page = transmission(page, 0.5, 2, 0, 4.0);
    one_page.e = 2048;
    for (int i = 0; i < 3; i++) {
      Job job = bench.make_job(3, page, 0, one_page, fields);
      job.stream_delay = 0;
      if (i == 2) {
        job.status_in = gdr::kStErrPool;
      }
      env.submit(job);
    }
    env.sim().wait_until([&] { return env.llr()->idle(); }, 200000, "streams of the parked queue");
    env.step(200);
    env.set_enable(3, true);
  }
  env.wait_idle(2000000, "the jobs of the error case");
  const std::string name = "queue " + std::to_string(queue);
  const uint32_t summary = 1u << queue;
  const uint32_t status_reg = GDR_REG_E_STATUS(static_cast<uint32_t>(queue));
  const uint32_t enable_reg = GDR_REG_E_IRQ_EN(static_cast<uint32_t>(queue));
  env.step(8);

  expect(env, env.read_reg(status_reg) == bit,
         "E_STATUS of " + name + " reads " + hex(env.read_reg(status_reg)) + ", expected " + hex(bit));
  expect(env, env.read_reg(GDR_REG_ERR_SUMMARY) == summary,
         "ERR_SUMMARY reads " + hex(env.read_reg(GDR_REG_ERR_SUMMARY)));
  expect(env, !irq_line(env, queue), "irq_o of " + name + " high with the error interrupt disabled");

  // sticky across later traffic
  const TransportBlock& more = bench.new_tb(2, 320);
  wait_done(env, bench.post_tb(queue, more, transmission(more, 0.5, 2, 0, 5.0), fields).back());
  env.step(40);
  expect(env, env.read_reg(status_reg) == bit, "E_STATUS of " + name + " cleared by later traffic");

  // enable and disable move the interrupt within one cycle of the write
  const RegAccess enable = env.regs().write(enable_reg, bit);
  expect(env, irq_within(env, queue, true, 1),
         "error interrupt of " + name + " not raised within one cycle of the enabling write");
  std::printf("error interrupt raised %llu cycles after the enabling write was accepted\n",
              static_cast<unsigned long long>(env.sim().cycle() - enable.accepted));
  const uint32_t irq_status = env.read_reg(GDR_REG_IRQ_STATUS);
  expect(env, GDR_IRQ_STATUS_ERROR(irq_status, queue) != 0 && GDR_IRQ_STATUS_LINE(irq_status, queue) != 0,
         "IRQ_STATUS reads " + hex(irq_status) + " with the error interrupt of " + name + " high");
  env.regs().write(enable_reg, 0);
  expect(env, irq_within(env, queue, false, 1),
         "error interrupt of " + name + " still high one cycle after the disabling write");
  expect(env, env.read_reg(status_reg) == bit, "disabling the interrupt cleared E_STATUS of " + name);
  expect(env, env.read_reg(GDR_REG_ERR_SUMMARY) == summary,
         "disabling the interrupt cleared ERR_SUMMARY");
  env.regs().write(enable_reg, GDR_E_ALL);
  expect(env, irq_within(env, queue, true, 1), "error interrupt of " + name + " not raised again");

  // ones on the clear bits change nothing, a one on the set bit clears it
  env.regs().write(status_reg, GDR_E_ALL & ~bit);
  env.sim().step(2);
  expect(env, env.read_reg(status_reg) == bit && irq_line(env, queue),
         "writing ones to the clear bits of E_STATUS changed " + name);
  env.regs().write(status_reg, bit);
  expect(env, irq_within(env, queue, false, 1),
         "error interrupt of " + name + " still high one cycle after the clearing write");
  expect(env, env.read_reg(status_reg) == 0, "E_STATUS of " + name + " not cleared");
  expect(env, env.read_reg(GDR_REG_ERR_SUMMARY) == 0, "ERR_SUMMARY not cleared");
  expect(env, (env.read_reg(GDR_REG_IRQ_STATUS) >> 16) == 0, "IRQ_STATUS error bits not cleared");
  env.regs().write(enable_reg, 0);
  bench.finish();
}

// completion interrupt: the timer never fires early and restarts when the
// consumer index moves, the level holds until the ring is empty, and a count
// and timer of zero never raise it
void test_spec_irq_rules(TestBench& bench) {
  Env& env = bench.env;
  Sim& sim = env.sim();
  env.start();
  constexpr int kTimer = 3000;
  QueueSetup timer;
  timer.irq_count = 0;
  timer.irq_timer = kTimer;
  env.setup_queue(0, timer);
  QueueSetup count;
  count.irq_count = 2;
  env.setup_queue(1, count);
  QueueSetup silent;
  silent.irq_count = 0;
  silent.irq_timer = 0;
  env.setup_queue(2, silent);
  for (int q = 0; q < 3; q++) {
    env.pause_completions(q, true);
  }
  JobFields fields;
  fields.harq_en = false;
  const TransportBlock& tb = bench.new_tb(2, 160);
  auto cpl_pi = [&](int q) {
    return env.regs().read(GDR_REG_Q_CPL_PI(static_cast<uint32_t>(q)));
  };

  // timer: the interrupt rises no earlier than kTimer cycles after the first
  // entry was written, and no later than kTimer plus a few cycles
  uint64_t written_after = sim.cycle();
  env.submit(bench.make_job(0, tb, 0, transmission(tb, 0.5, 2, 0, 100.0), fields), false);
  env.submit(bench.make_job(0, tb, 0, transmission(tb, 0.5, 2, 0, 100.0), fields), false);
  env.doorbell(0);
  RegAccess pi;
  while (true) {
    pi = cpl_pi(0);
    if ((pi.data & 0xffffu) != 0) {
      break;
    }
    expect(env, !irq_line(env, 0), "queue 0 interrupt high with an empty ring");
    written_after = pi.start;
    if (sim.cycle() > written_after + 400000) {
      sim.fail("no completion on queue 0");
      return;
    }
  }
  const uint64_t written_by = pi.done;
  while (!irq_line(env, 0)) {
    if (sim.cycle() > written_by + kTimer + 4) {
      sim.fail("timer interrupt of queue 0 late");
      break;
    }
    sim.step();
  }
  const uint64_t rise = sim.cycle();
  expect(env, rise >= written_after + kTimer,
         "timer interrupt of queue 0 rose " + std::to_string(rise - written_after) +
             " cycles after the first entry, before its timer of " + std::to_string(kTimer));

  // level: consuming one of two entries keeps the interrupt high
  sim.wait_until([&] { return (cpl_pi(0).data & 0xffffu) == 2; }, 400000, "second completion on queue 0");
  env.write_reg(GDR_REG_Q_CPL_CI(0), 1);
  sim.step(kTimer / 2);
  expect(env, irq_line(env, 0), "queue 0 interrupt fell with one entry left unconsumed");
  env.pause_completions(0, false);
  expect(env, irq_within(env, 0, false, 2), "queue 0 interrupt high after its ring was consumed");

  // the age restarts at a consumer update: two entries, one consumed after a
  // while, so the timer counts from that write
  env.pause_completions(0, true);
  env.submit(bench.make_job(0, tb, 0, transmission(tb, 0.5, 2, 0, 100.0), fields), false);
  env.submit(bench.make_job(0, tb, 0, transmission(tb, 0.5, 2, 0, 100.0), fields), false);
  env.doorbell(0);
  sim.wait_until([&] { return (cpl_pi(0).data & 0xffffu) == 4; }, 400000, "two more completions on queue 0");
  const RegAccess consumed = env.regs().write(GDR_REG_Q_CPL_CI(0), 3);
  expect(env, !irq_line(env, 0), "timer interrupt of queue 0 rose before the consumer update");
  while (!irq_line(env, 0)) {
    if (sim.cycle() > consumed.done + kTimer + 4) {
      sim.fail("restarted timer interrupt of queue 0 late");
      break;
    }
    sim.step();
  }
  expect(env, sim.cycle() >= consumed.start + kTimer,
         "timer interrupt of queue 0 rose " + std::to_string(sim.cycle() - consumed.start) +
             " cycles after the consumer update, before its timer of " + std::to_string(kTimer));
  env.pause_completions(0, false);

  // count: one entry is below the count of two
  env.submit(bench.make_job(1, tb, 0, transmission(tb, 0.5, 2, 0, 100.0), fields));
  sim.wait_until([&] { return (cpl_pi(1).data & 0xffffu) == 1; }, 400000, "completion on queue 1");
  sim.step(2 * kTimer);
  expect(env, !irq_line(env, 1), "queue 1 interrupt high with one entry and a count of two");
  env.submit(bench.make_job(1, tb, 0, transmission(tb, 0.5, 2, 0, 100.0), fields));
  sim.wait_until([&] { return irq_line(env, 1); }, 400000, "queue 1 interrupt at two entries");
  expect(env, (cpl_pi(1).data & 0xffffu) == 2, "queue 1 interrupt rose before its second entry");

  // both conditions off: never raised
  for (int i = 0; i < 2; i++) {
    env.submit(bench.make_job(2, tb, 0, transmission(tb, 0.5, 2, 0, 100.0), fields));
  }
  sim.wait_until([&] { return (cpl_pi(2).data & 0xffffu) == 2; }, 400000, "completions on queue 2");
  for (int i = 0; i < 2 * kTimer; i++) {
    if (irq_line(env, 2)) {
      sim.fail("queue 2 interrupt raised with its count and timer both zero");
      break;
    }
    sim.step();
  }
  for (int q = 0; q < 3; q++) {
    env.pause_completions(q, false);
  }
  bench.finish();
}

// long decodes of queue 0 that keep a flush busy
std::vector<int> post_long_jobs(TestBench& bench, int queue, int count) {
  JobFields slow;
  slow.et_en = false;
  slow.iter_limit = 16;
  slow.harq_en = false;
  std::vector<int> ids;
  for (int i = 0; i < count; i++) {
    const TransportBlock& tb = bench.tb_for_zc(1, 192, 1);
    const std::vector<int> posted = bench.post_tb(queue, tb, transmission(tb, 0.5, 2, 0, 3.0), slow);
    ids.insert(ids.end(), posted.begin(), posted.end());
  }
  return ids;
}

uint32_t wait_flush_done(Env& env, int queue) {
  const uint32_t ctrl_reg = GDR_REG_Q_CTRL(static_cast<uint32_t>(queue));
  const uint64_t limit = env.sim().cycle() + 2000000;
  uint32_t ctrl = env.read_reg(ctrl_reg);
  while ((ctrl & GDR_Q_CTRL_FLUSH_DONE) == 0) {
    if (env.sim().cycle() >= limit) {
      env.sim().fail("queue " + std::to_string(queue) + " flush not done");
      break;
    }
    env.step(32);
    ctrl = env.read_reg(ctrl_reg);
  }
  return ctrl;
}

// doorbells during a flush are dropped with the consumer index following the
// producer index; a second flush clears flush done; after flush done the
// queue fetches normally and completions carry their own ring index
void test_spec_flush_doorbell(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  const uint32_t ctrl_reg = GDR_REG_Q_CTRL(0);

  // an idle flush first, so that flush done is set before the real one
  env.flush(0, 200000);
  expect(env, (env.read_reg(ctrl_reg) & GDR_Q_CTRL_FLUSH_DONE) != 0, "flush done not set");

  const std::vector<int> busy = post_long_jobs(bench, 0, 3);
  env.sim().wait_until([&] { return env.read_reg(GDR_REG_Q_DESC_CI(0)) == 3; }, 200000,
                       "the fetch of the long jobs");
  // flush once the engines decode, so that the flush lasts
  if (!env.look_aside()) {
    env.sim().wait_until([&] { return env.llr()->idle(); }, 200000, "the LLRs of the long jobs");
  }
  env.step(1500);
  for (int id : busy) {
    env.job(id).may_flush = true;
  }
  JobFields quick;
  quick.harq_en = false;
  const TransportBlock& other = bench.new_tb(2, 320);
  const int other_id = env.submit(bench.make_job(1, other, 0, transmission(other, 0.5, 2, 0, 5.0), quick));

  env.write_reg(ctrl_reg, GDR_Q_CTRL_ENABLE | GDR_Q_CTRL_FLUSH);
  const uint32_t flushing = env.read_reg(ctrl_reg);
  expect(env, (flushing & GDR_Q_CTRL_FLUSH) != 0 && (flushing & GDR_Q_CTRL_FLUSH_DONE) == 0,
         "Q_CTRL reads " + hex(flushing) + " after a flush request, expected flushing and not done");
  expect(env, GDR_STATUS_FLUSHING(env.read_reg(GDR_REG_STATUS), 0) != 0,
         "STATUS does not show queue 0 flushing");

  // doorbells while the flush lasts
  const TransportBlock& dropped_tb = bench.new_tb(2, 200);
  std::vector<int> dropped;
  for (int i = 0; i < 2; i++) {
    dropped.push_back(env.submit(bench.make_job(0, dropped_tb, 0,
                                                transmission(dropped_tb, 0.5, 2, 0, 5.0), quick)));
  }
  env.sim().step(8);
  const uint32_t desc_pi = env.read_reg(GDR_REG_Q_DESC_PI(0));
  const uint32_t desc_ci = env.read_reg(GDR_REG_Q_DESC_CI(0));
  const uint32_t still = env.read_reg(ctrl_reg);
  expect(env, (still & GDR_Q_CTRL_FLUSH) != 0,
         "the flush ended before the doorbells could be checked; the long jobs are too short");
  expect(env, desc_pi == 5 && desc_ci == desc_pi,
         "during the flush Q_DESC_PI reads " + std::to_string(desc_pi) + " and Q_DESC_CI " +
             std::to_string(desc_ci) + ", expected both 5");

  const uint32_t done = wait_flush_done(env, 0);
  expect(env, (done & GDR_Q_CTRL_FLUSH) == 0, "queue 0 reports flush done while still flushing");
  env.step(2000);
  for (int id : dropped) {
    expect(env, !env.job(id).done, "a descriptor posted during the flush completed");
  }
  wait_done(env, other_id);
  // bookkeeping of the dropped descriptors; this flush finds nothing in flight
  env.flush(0, 200000);
  for (int id : busy) {
    expect(env, env.job(id).done, "a job in flight at the flush never completed");
  }
  expect(env, env.totals(0).flushed >= 1, "no job of queue 0 completed FLUSHED");

  // normal fetches after flush done, ring indices 5 and up
  const TransportBlock& after = bench.new_tb(2, 256);
  JobFields fresh;
  const std::vector<int> late = bench.post_tb(0, after, transmission(after, 0.5, 2, 0, 5.0), fresh);
  bench.finish();
  expect(env, env.job(late.front()).ring_index == 5 && env.job(late.front()).cpl.status == gdr::kStOk,
         "the first job after the flush did not complete OK at ring index 5");
}

// CTRL flushes every queue: STATUS shows each flush and its end
void test_spec_flush_all(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  std::vector<int> busy = post_long_jobs(bench, 0, 2);
  const std::vector<int> second = post_long_jobs(bench, 1, 2);
  busy.insert(busy.end(), second.begin(), second.end());
  env.sim().wait_until(
      [&] {
        return env.read_reg(GDR_REG_Q_DESC_CI(0)) == 2 && env.read_reg(GDR_REG_Q_DESC_CI(1)) == 2;
      },
      200000, "the fetch of the long jobs");
  for (int id : busy) {
    env.job(id).may_flush = true;
  }
  env.write_reg(GDR_REG_CTRL, GDR_CTRL_FLUSH_ALL);
  const uint32_t status = env.read_reg(GDR_REG_STATUS);
  expect(env, (status & 0x3u) == 0x3u && (status >> 16 & 0x3u) == 0,
         "STATUS reads " + hex(status) + " after CTRL requested a flush of every queue");
  const uint64_t limit = env.sim().cycle() + 2000000;
  while (env.read_reg(GDR_REG_STATUS) != 0xffff0000u) {
    if (env.sim().cycle() >= limit) {
      env.sim().fail("STATUS reads " + hex(env.read_reg(GDR_REG_STATUS)) +
                     ", not every queue reported flush done");
      break;
    }
    env.step(32);
  }
  for (uint32_t q = 0; q < GDR_NUM_QUEUES; q++) {
    const uint32_t ctrl = env.read_reg(GDR_REG_Q_CTRL(q));
    const uint32_t enable = q < 2 ? GDR_Q_CTRL_ENABLE : 0u;
    expect(env, ctrl == (enable | GDR_Q_CTRL_FLUSH_DONE),
           "Q_CTRL(" + std::to_string(q) + ") reads " + hex(ctrl) + " after the flush of every queue");
  }
  // bookkeeping of the flushed queues; these flushes find nothing in flight
  env.flush(0, 200000);
  env.flush(1, 200000);
  for (int id : busy) {
    expect(env, env.job(id).done, "a job in flight at the flush never completed");
  }
  expect(env, env.totals(0).flushed + env.totals(1).flushed >= 1, "no job completed FLUSHED");

  JobFields fresh;
  for (int q = 0; q < 2; q++) {
    const TransportBlock& tb = bench.new_tb(2, 240 + 16 * q);
    fresh.harq_proc = 9;
    bench.post_tb(q, tb, transmission(tb, 0.5, 2, 0, 5.0), fresh);
  }
  bench.finish();
}

// disabling a queue stops its fetch; fetched jobs complete, the rest wait
void test_spec_disable(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  JobFields fields;
  fields.harq_en = false;
  fields.et_en = false;
  fields.iter_limit = 8;
  std::vector<int> fetched;
  for (int i = 0; i < 4; i++) {
    const TransportBlock& tb = bench.tb_for_zc(1, 128, 1);
    fetched.push_back(env.submit(bench.make_job(0, tb, 0, transmission(tb, 0.5, 2, 0, 4.0), fields)));
  }
  env.sim().wait_until([&] { return env.read_reg(GDR_REG_Q_DESC_CI(0)) == 4; }, 200000,
                       "the fetch of four jobs");
  env.set_enable(0, false);
  std::vector<int> parked;
  for (int i = 0; i < 3; i++) {
    const TransportBlock& tb = bench.new_tb(2, 280);
    parked.push_back(env.submit(bench.make_job(0, tb, 0, transmission(tb, 0.5, 2, 0, 5.0), fields)));
  }
  for (int id : fetched) {
    wait_done(env, id);
  }
  env.step(20000);
  expect(env, env.read_reg(GDR_REG_Q_DESC_CI(0)) == 4, "Q_DESC_CI moved while the queue was disabled");
  expect(env, env.read_reg(GDR_REG_Q_DESC_PI(0)) == 7, "doorbells of the disabled queue were lost");
  for (int id : parked) {
    expect(env, !env.job(id).done, "a job posted to the disabled queue completed");
  }
  env.set_enable(0, true);
  bench.finish();
}

// retransmissions and a new-data indicator of one process, all in flight at
// once, so prefetches meet the write-backs of earlier jobs of the process
void test_spec_harq_in_flight(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  env.setup_queue(1, QueueSetup());
  JobFields fields;
  fields.harq_proc = 3;
  // no transmission decodes alone, so only the last job of a chain can pass
  // its CRC and free the chain
  const TransportBlock& first = bench.tb_for_zc(1, 128, 1);
  for (int rv : {0, 2, 3}) {
    bench.post_tb(0, first, transmission(first, 0.8, 2, rv, -3.0), fields);
  }
  fields.ndi = true;
  const TransportBlock& next = bench.tb_for_zc(1, 128, 1);
  for (int rv : {0, 2}) {
    bench.post_tb(0, next, transmission(next, 0.8, 2, rv, -3.0), fields);
  }
  // a second process on another queue keeps the other engine busy
  JobFields other;
  other.harq_proc = 3;
  const TransportBlock& busy = bench.tb_for_zc(2, 128, 1);
  for (int rv : {0, 2}) {
    bench.post_tb(1, busy, transmission(busy, 0.6, 2, rv, -2.5), other);
  }
  bench.finish();
  expect(env, env.totals(0).ok == 5 && env.totals(1).ok == 2, "a job did not complete OK");
}

// small rings wrap many times; a log2 size above 16 acts as 16 (look-aside)
void test_spec_ring_wrap(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  JobFields fields;
  fields.harq_en = false;
  int jobs = 0;
  if (env.look_aside()) {
    QueueSetup tiny;
    tiny.desc_log2 = 1;
    tiny.cpl_log2 = 1;
    env.setup_queue(0, tiny);
    QueueSetup huge;
    huge.desc_log2 = 20;
    huge.cpl_log2 = 17;
    env.setup_queue(1, huge);
    jobs = 12;
    for (int i = 0; i < 6; i++) {
      const TransportBlock& tb = bench.new_tb(2, 200 + 8 * i);
      env.submit(bench.make_job(1, tb, 0, transmission(tb, 0.5, 2, 0, 5.0), fields));
    }
  } else {
    env.setup_queue(0, QueueSetup());
    jobs = 3 * kInlineRing + 4;
  }
  const TransportBlock& tb = bench.new_tb(2, 160);
  for (int i = 0; i < jobs; i++) {
    Job job = bench.make_job(0, tb, 0, transmission(tb, 0.5, 2, 0, 100.0), fields);
    env.submit(job, i % 2 == 1 || i + 1 == jobs);
  }
  bench.finish();
  expect(env, env.totals(0).ok == static_cast<uint64_t>(jobs), "not every job of the wrapped rings decoded");
  expect(env, (env.read_reg(GDR_REG_Q_DESC_CI(0)) & 0xffffu) == static_cast<uint32_t>(jobs),
         "Q_DESC_CI does not count every fetched descriptor");
}

// reserved descriptor bits are ignored
void test_spec_desc_reserved(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  const bool la = env.look_aside();
  // reserved bits of words 1 to 7; words 8 to 11 hold addresses only in the
  // look-aside build, and 12 to 15 are reserved in both
  uint32_t reserved[16] = {0,           0xf0fcee00u, 0xfffe0000u, 0xffff8000u,
                           0xffffc000u, 0xffe00000u, 0xe0800000u, la ? kAllOnes : 0xffffff00u,
                           0,           0,           0,           0,
                           kAllOnes,    kAllOnes,    kAllOnes,    kAllOnes};
  if (!la) {
    for (int w = 8; w < 12; w++) {
      reserved[w] = kAllOnes;
    }
  }
  JobFields fields;
  for (int i = 0; i < 4; i++) {
    const TransportBlock& tb = bench.new_tb(i % 2 ? 1 : 2, 400 + 64 * i);
    fields.harq_proc = i;
    const int id = env.submit(bench.make_job(0, tb, 0, transmission(tb, 0.5, 2, 0, 4.0), fields), false);
    const Job& job = env.job(id);
    if (la) {
      const uint64_t base = (static_cast<uint64_t>(env.read_reg(GDR_REG_Q_DESC_BASE_HI(0))) << 32) |
                            env.read_reg(GDR_REG_Q_DESC_BASE_LO(0));
      const uint64_t slot = base + 64u * static_cast<uint64_t>(job.ring_index % (1 << QueueSetup().desc_log2));
      for (int w = 0; w < 16; w++) {
        const uint64_t addr = slot + 4u * static_cast<uint64_t>(w);
        env.host_memory().write32(addr, env.host_memory().read32(addr) | reserved[w]);
      }
    } else {
      const uint32_t slot = static_cast<uint32_t>(job.ring_index % kInlineRing);
      for (uint32_t w = 0; w < 12; w++) {
        const uint32_t addr = GDR_DESC_WINDOW(0u, slot, w);
        env.write_reg(addr, env.read_reg(addr) | reserved[w]);
      }
    }
    env.doorbell(0);
  }
  bench.finish();
  expect(env, env.totals(0).ok == 4 && env.totals(0).tbs_checked == 4,
         "a descriptor with reserved bits set did not decode");
}

// inline build: window reads of descriptor slots while the ring is fetched
void test_spec_in_window_read(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  JobFields fields;
  fields.harq_en = false;
  std::vector<int> ids;
  for (int i = 0; i < 8; i++) {
    const TransportBlock& tb = bench.new_tb(2, 160 + 8 * i);
    ids.push_back(env.submit(bench.make_job(0, tb, 0, transmission(tb, 0.5, 2, 0, 100.0), fields), false));
  }
  std::vector<std::vector<uint32_t>> words(ids.size());
  for (size_t i = 0; i < ids.size(); i++) {
    const uint32_t slot = static_cast<uint32_t>(env.job(ids[i]).ring_index % kInlineRing);
    for (uint32_t w = 0; w < 8; w++) {
      words[i].push_back(env.read_reg(GDR_DESC_WINDOW(0u, slot, w)));
    }
  }
  env.doorbell(0);
  // reads back to back from the doorbell until every descriptor is fetched
  int rounds = 0;
  while (env.read_reg(GDR_REG_Q_DESC_CI(0)) != ids.size() || rounds < 2) {
    for (size_t i = 0; i < ids.size(); i++) {
      const uint32_t slot = static_cast<uint32_t>(env.job(ids[i]).ring_index % kInlineRing);
      for (uint32_t w = 0; w < 8; w++) {
        const uint32_t seen = env.read_reg(GDR_DESC_WINDOW(0u, slot, w));
        expect(env, seen == words[i][w], "descriptor slot " + std::to_string(slot) + " word " +
                                             std::to_string(w) + " reads " + hex(seen) +
                                             " during the fetch, written " + hex(words[i][w]));
      }
    }
    rounds++;
  }
  bench.finish();
  expect(env, env.totals(0).ok == ids.size(), "a job fetched under window reads did not decode");
}

}  // namespace

std::vector<TestCase> spec_tests() {
  return {
      {"spec_registers", "every register's reset value, also after a reset in traffic, access rules",
       true, true, test_spec_registers},
      {"spec_error_status", "a sticky E_STATUS bit, its interrupt enabled, disabled and cleared", true,
       true, test_spec_error_status},
      {"spec_irq_rules", "timer lower bound and restart, level until consumed, both conditions off",
       true, true, test_spec_irq_rules},
      {"spec_flush_doorbell", "doorbells during a flush, flush done cleared and set, ring indices after",
       true, true, test_spec_flush_doorbell},
      {"spec_flush_all", "CTRL flushes every queue while two decode", true, true, test_spec_flush_all},
      {"spec_disable", "a queue disabled with jobs fetched and doorbells after", true, true,
       test_spec_disable},
      {"spec_harq_in_flight", "retransmissions and a new-data indicator of one process in flight at once",
       true, true, test_spec_harq_in_flight},
      {"spec_ring_wrap", "rings wrapping many times, a log2 size above 16", true, true,
       test_spec_ring_wrap},
      {"spec_desc_reserved", "descriptors with every reserved bit set", true, true,
       test_spec_desc_reserved},
      {"spec_in_window_read", "descriptor window reads while the ring is fetched", false, true,
       test_spec_in_window_read},
  };
}

}  // namespace gdr_tb
