#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "gdr_axi_mem.h"
#include "gdr_reg_bus.h"
#include "gdr_sim.h"
#include "gdr_stream.h"
#include "verilated.h"

using namespace gdr_tb;

namespace {

// the design side is played by the agents below
class NullDut : public Dut {
 public:
  Variant variant() const override { return Variant::kLookAside; }
  const char* name() const override { return "stand-in"; }
  void write_inputs() override {}
  void eval() override {}
  void read_outputs() override {}
  void clock() override {}
  void finish() override {}
};

struct Burst {
  bool write = false;
  uint32_t id = 0;
  uint64_t addr = 0;
  int beats = 1;
  std::vector<Beat> data;
  std::vector<Beat> expect;
  std::vector<bool> known;
  uint64_t issued = 0;
};

// AXI master that writes bursts, reads them back and checks the data
class AxiMaster : public Agent {
 public:
  AxiMaster(Sim& sim, AxiBus& bus, uint64_t seed) : sim_(sim), bus_(bus), rng_(seed) {}

  std::deque<Burst> to_issue;
  std::map<uint32_t, std::deque<Burst>> reads_open;
  std::map<uint32_t, std::deque<Burst>> writes_open;
  std::deque<Burst> w_data;
  std::map<uint64_t, Beat> written;
  int read_beat = 0;
  int responses = 0;
  int errors = 0;
  uint64_t min_latency = ~0ull;

  void drive() override {
    bus_.arvalid = false;
    bus_.awvalid = false;
    bus_.rready = !rng_.chance(0.3);
    bus_.bready = !rng_.chance(0.3);
    if (!to_issue.empty() && outstanding(to_issue.front().write) < 16) {
      const Burst& next = to_issue.front();
      if (next.write) {
        bus_.awvalid = true;
        bus_.awid = next.id;
        bus_.awaddr = next.addr;
        bus_.awlen = static_cast<uint32_t>(next.beats - 1);
        bus_.awsize = 5;
        bus_.awburst = 1;
      } else {
        bus_.arvalid = true;
        bus_.arid = next.id;
        bus_.araddr = next.addr;
        bus_.arlen = static_cast<uint32_t>(next.beats - 1);
        bus_.arsize = 5;
        bus_.arburst = 1;
      }
    }
    bus_.wvalid = false;
    if (!w_data.empty()) {
      const Burst& burst = w_data.front();
      bus_.wvalid = true;
      bus_.wdata = burst.data[static_cast<size_t>(w_beat_)];
      bus_.wstrb = 0xffffffffu;
      bus_.wlast = w_beat_ + 1 == burst.beats;
    }
  }

  void sample() override {
    if (bus_.awvalid && bus_.awready) {
      Burst burst = to_issue.front();
      burst.issued = sim_.cycle();
      to_issue.pop_front();
      writes_open[burst.id].push_back(burst);
      w_data.push_back(burst);
    } else if (bus_.arvalid && bus_.arready) {
      Burst burst = to_issue.front();
      burst.issued = sim_.cycle();
      to_issue.pop_front();
      // the read sees the writes acknowledged before it was accepted
      for (int beat = 0; beat < burst.beats; beat++) {
        const uint64_t addr = burst.addr + 32u * static_cast<uint64_t>(beat);
        burst.known.push_back(written.count(addr) != 0);
        burst.expect.push_back(written.count(addr) ? written[addr] : Beat{});
      }
      reads_open[burst.id].push_back(burst);
    }
    if (bus_.wvalid && bus_.wready) {
      w_beat_++;
      if (w_beat_ == w_data.front().beats) {
        w_beat_ = 0;
        w_data.pop_front();
      }
    }
    if (bus_.bvalid && bus_.bready) {
      std::deque<Burst>& open = writes_open[bus_.bid];
      if (open.empty()) {
        sim_.fail("B response for an ID without writes");
      }
      const Burst burst = open.front();
      open.pop_front();
      responses++;
      errors += bus_.bresp != kRespOkay;
      min_latency = std::min(min_latency, sim_.cycle() - burst.issued);
      if (bus_.bresp == kRespOkay) {
        for (int beat = 0; beat < burst.beats; beat++) {
          written[burst.addr + 32u * static_cast<uint64_t>(beat)] = burst.data[static_cast<size_t>(beat)];
        }
      }
    }
    if (bus_.rvalid && bus_.rready) {
      std::deque<Burst>& open = reads_open[bus_.rid];
      if (open.empty()) {
        sim_.fail("R beat for an ID without reads");
      }
      Burst& burst = open.front();
      const int beat = burst.beats - static_cast<int>(burst.data.size());
      const uint64_t addr = burst.addr + 32u * static_cast<uint64_t>(beat);
      if (bus_.rresp == kRespOkay && burst.known[static_cast<size_t>(beat)] &&
          burst.expect[static_cast<size_t>(beat)] != bus_.rdata) {
        sim_.fail("read data differs from the data written at " + hex(addr));
      }
      errors += bus_.rresp != kRespOkay;
      min_latency = std::min(min_latency, sim_.cycle() - burst.issued);
      burst.data.pop_back();
      if (bus_.rlast != burst.data.empty()) {
        sim_.fail("RLAST on the wrong beat");
      }
      if (burst.data.empty()) {
        open.pop_front();
        responses++;
      }
    }
  }

  int outstanding(bool write) const {
    int count = 0;
    for (const auto& entry : write ? writes_open : reads_open) {
      count += static_cast<int>(entry.second.size());
    }
    return count;
  }

  bool idle() const {
    if (!to_issue.empty() || !w_data.empty()) {
      return false;
    }
    for (const auto& entry : reads_open) {
      if (!entry.second.empty()) {
        return false;
      }
    }
    for (const auto& entry : writes_open) {
      if (!entry.second.empty()) {
        return false;
      }
    }
    return true;
  }

 private:
  Sim& sim_;
  AxiBus& bus_;
  Rng rng_;
  int w_beat_ = 0;
};

// AXI4-Lite register file with random ready delays
class AxilSlave : public Agent {
 public:
  AxilSlave(AxilBus& bus, uint64_t seed) : bus_(bus), rng_(seed), regs_(64, 0) {}

  void drive() override {
    bus_.awready = !have_aw_ && !rng_.chance(0.4);
    bus_.wready = !have_w_ && !rng_.chance(0.4);
    bus_.arready = !bus_.rvalid && !rng_.chance(0.4);
  }

  void sample() override {
    if (bus_.awvalid && bus_.awready) {
      have_aw_ = true;
      aw_ = bus_.awaddr;
    }
    if (bus_.wvalid && bus_.wready) {
      have_w_ = true;
      w_ = bus_.wdata;
      strb_ = bus_.wstrb;
    }
    if (bus_.bvalid && bus_.bready) {
      bus_.bvalid = false;
    }
    if (bus_.rvalid && bus_.rready) {
      bus_.rvalid = false;
    }
    if (have_aw_ && have_w_ && !bus_.bvalid) {
      const bool mapped = aw_ < 256 && aw_ % 4 == 0;
      if (mapped) {
        uint32_t& reg = regs_[aw_ / 4];
        for (int byte = 0; byte < 4; byte++) {
          if ((strb_ >> byte) & 1u) {
            reg = (reg & ~(0xffu << (8 * byte))) | (w_ & (0xffu << (8 * byte)));
          }
        }
      }
      bus_.bvalid = true;
      bus_.bresp = mapped ? kRespOkay : kRespSlvErr;
      have_aw_ = false;
      have_w_ = false;
    }
    if (bus_.arvalid && bus_.arready) {
      const bool mapped = bus_.araddr < 256 && bus_.araddr % 4 == 0;
      bus_.rvalid = true;
      bus_.rdata = mapped ? regs_[bus_.araddr / 4] : 0;
      bus_.rresp = mapped ? kRespOkay : kRespSlvErr;
    }
  }

 private:
  AxilBus& bus_;
  Rng rng_;
  std::vector<uint32_t> regs_;
  bool have_aw_ = false;
  bool have_w_ = false;
  uint32_t aw_ = 0;
  uint32_t w_ = 0;
  uint32_t strb_ = 0;
};

// APB register file with random wait states
class ApbSlave : public Agent {
 public:
  ApbSlave(ApbBus& bus, uint64_t seed) : bus_(bus), rng_(seed), regs_(64, 0) {}

  void drive() override {
    bus_.pready = bus_.psel && bus_.penable && !rng_.chance(0.5);
    const bool mapped = bus_.paddr < 256 && bus_.paddr % 4 == 0;
    bus_.pslverr = !mapped;
    bus_.prdata = mapped ? regs_[bus_.paddr / 4] : 0;
  }

  void sample() override {
    const bool mapped = bus_.paddr < 256 && bus_.paddr % 4 == 0;
    if (bus_.psel && bus_.penable && bus_.pready && mapped && bus_.pwrite) {
      regs_[bus_.paddr / 4] = bus_.pwdata;
    }
  }

 private:
  ApbBus& bus_;
  Rng rng_;
  std::vector<uint32_t> regs_;
};

// stream loop: the input stream is received here, the output stream sent
class StreamPeer : public Agent {
 public:
  StreamPeer(Sim& sim, AxisLlrBus& in, AxisOutBus& out) : sim_(sim), in_(in), out_(out) {}

  std::map<uint32_t, std::vector<int8_t>> received;
  std::map<uint32_t, std::vector<uint32_t>> keeps;
  std::map<uint32_t, int> lasts;
  std::deque<OutChunk> to_send;

  void drive() override {
    in_.tready = !sim_.ports_quiet();
    if (out_taken_) {
      out_.tvalid = false;
      out_taken_ = false;
    }
    if (!out_.tvalid && !to_send.empty() && !sim_.ports_quiet()) {
      const OutChunk& chunk = to_send.front();
      const size_t first = static_cast<size_t>(sent_) * 32;
      const size_t count = std::min<size_t>(32, chunk.bytes.size() - first);
      out_.tdata.fill(0);
      for (size_t i = 0; i < count; i++) {
        out_.tdata[i / 4] |= static_cast<uint32_t>(chunk.bytes[first + i]) << (8 * (i % 4));
      }
      out_.tkeep = count == 32 ? 0xffffffffu : ((1u << count) - 1u);
      const bool last = first + count == chunk.bytes.size();
      out_.tuser = chunk.tag | (static_cast<uint64_t>(chunk.queue) << 32) |
                   (last ? (1ull << 43) : 0) | (last && chunk.tb_crc_ok ? (1ull << 42) : 0);
      out_.tlast = last && chunk.tb_last;
      out_.tvalid = true;
    }
  }

  void sample() override {
    if (in_.tvalid && in_.tready) {
      keeps[in_.tuser].push_back(in_.tkeep);
      lasts[in_.tuser] += in_.tlast ? 1 : 0;
      std::vector<int8_t>& bytes = received[in_.tuser];
      for (int i = 0; i < 32; i++) {
        if ((in_.tkeep >> i) & 1u) {
          bytes.push_back(static_cast<int8_t>(in_.tdata[static_cast<size_t>(i / 4)] >> (8 * (i % 4))));
        }
      }
    }
    if (out_.tvalid && out_.tready) {
      out_taken_ = true;
      sent_++;
      if (static_cast<size_t>(sent_) * 32 >= to_send.front().bytes.size()) {
        sent_ = 0;
        to_send.pop_front();
      }
    }
  }

 private:
  Sim& sim_;
  AxisLlrBus& in_;
  AxisOutBus& out_;
  int sent_ = 0;
  bool out_taken_ = false;
};

struct Bench {
  VerilatedContext context;
  NullDut dut;
  Sim sim;
  Bench() : sim(dut, &context) {}
};

using Check = std::function<void()>;

bool expect_pass(const char* name, const Check& check) {
  try {
    check();
    std::printf("PASS %s\n", name);
    return true;
  } catch (const std::exception& error) {
    std::printf("FAIL %s: %s\n", name, error.what());
    return false;
  }
}

bool expect_failure(const char* name, const Check& check) {
  try {
    check();
  } catch (const TestFailure&) {
    std::printf("PASS %s (the violation was caught)\n", name);
    return true;
  }
  std::printf("FAIL %s: the violation went unnoticed\n", name);
  return false;
}

void axi_traffic(int latency, double backpressure, bool with_error) {
  Bench bench;
  SparseMemory memory;
  AxiSlaveConfig config;
  config.read_latency = latency;
  config.write_latency = latency;
  config.backpressure = backpressure;
  AxiMaster master(bench.sim, bench.dut.m0, 11);
  AxiSlaveMem slave(bench.sim, bench.dut.m0, memory, config, 12);
  bench.sim.add(&master);
  bench.sim.add(&slave);
  ErrorRule rule;
  rule.lo = 0x8000;
  rule.hi = 0x9000;
  rule.count = -1;
  if (with_error) {
    slave.add_error(rule);
  }
  Rng rng(5);
  for (int i = 0; i < 40; i++) {
    Burst burst;
    burst.write = true;
    burst.id = static_cast<uint32_t>(rng.uniform(0, 3));
    burst.beats = rng.uniform(1, 8);
    burst.addr = 0x1000u * static_cast<uint64_t>(i) + 32u * static_cast<uint64_t>(rng.uniform(0, 100));
    for (int beat = 0; beat < burst.beats; beat++) {
      Beat data;
      for (uint32_t& word : data) {
        word = static_cast<uint32_t>(rng.next());
      }
      burst.data.push_back(data);
    }
    master.to_issue.push_back(burst);
    Burst read = burst;
    read.write = false;
    read.id = static_cast<uint32_t>(rng.uniform(0, 3));
    master.to_issue.push_back(read);
  }
  bench.sim.wait_until([&] { return master.idle(); }, 200000, "AXI traffic");
  if (master.responses != 80) {
    bench.sim.fail("expected 80 responses, saw " + std::to_string(master.responses));
  }
  if (master.min_latency < static_cast<uint64_t>(latency)) {
    bench.sim.fail("a response came before the configured latency");
  }
  if (with_error != (master.errors > 0)) {
    bench.sim.fail("error responses do not follow the injection rule");
  }
}

// one beat in the middle of a read burst answered with SLVERR
void axi_beat_error() {
  Bench bench;
  SparseMemory memory;
  AxiSlaveConfig config;
  config.read_latency = 10;
  AxiMaster master(bench.sim, bench.dut.m0, 11);
  AxiSlaveMem slave(bench.sim, bench.dut.m0, memory, config, 12);
  bench.sim.add(&master);
  bench.sim.add(&slave);
  ErrorRule rule;
  rule.beat = true;
  rule.lo = 0x2060;
  rule.hi = 0x2080;
  ErrorRule& added = slave.add_error(rule);
  std::vector<std::pair<uint64_t, int>> calls;
  slave.on_read = [&](uint64_t addr, int beats, uint32_t resp) {
    if (resp != kRespOkay) {
      calls.push_back({addr, beats});
    }
  };
  Burst burst;
  burst.write = true;
  burst.addr = 0x2000;
  burst.beats = 8;
  for (int beat = 0; beat < burst.beats; beat++) {
    Beat data;
    data.fill(0x01010101u * static_cast<uint32_t>(beat + 1));
    burst.data.push_back(data);
  }
  master.to_issue.push_back(burst);
  bench.sim.wait_until([&] { return master.idle(); }, 2000, "write");
  Burst read = burst;
  read.write = false;
  master.to_issue.push_back(read);
  master.to_issue.push_back(read);
  bench.sim.wait_until([&] { return master.idle(); }, 2000, "reads");
  if (master.errors != 1 || added.hits != 1) {
    bench.sim.fail("expected one failed beat, saw " + std::to_string(master.errors) +
                   " error responses and " + std::to_string(added.hits) + " rule hits");
  }
  if (calls.size() != 1 || calls[0].first != 0x2060 || calls[0].second != 1) {
    bench.sim.fail("the failed beat was not reported alone at its address");
  }
}

}  // namespace

int main() {
  int failed = 0;

  failed += !expect_pass("axi memory, short latency, no backpressure", [] { axi_traffic(4, 0.0, false); });
  failed += !expect_pass("axi memory, 400 cycles, backpressure 0.5", [] { axi_traffic(400, 0.5, false); });
  failed += !expect_pass("axi memory, error injection", [] { axi_traffic(30, 0.2, true); });
  failed += !expect_pass("axi memory, one failed beat of a burst", [] { axi_beat_error(); });

  failed += !expect_failure("axi burst across 4 KiB", [] {
    Bench bench;
    SparseMemory memory;
    AxiMaster master(bench.sim, bench.dut.m0, 1);
    AxiSlaveMem slave(bench.sim, bench.dut.m0, memory, AxiSlaveConfig(), 2);
    bench.sim.add(&master);
    bench.sim.add(&slave);
    Burst burst;
    burst.addr = 0xfe0;
    burst.beats = 2;
    master.to_issue.push_back(burst);
    bench.sim.wait_until([&] { return master.idle(); }, 1000, "burst");
  });
  failed += !expect_failure("axi valid in reset", [] {
    Bench bench;
    SparseMemory memory;
    AxiMaster master(bench.sim, bench.dut.m0, 1);
    AxiSlaveMem slave(bench.sim, bench.dut.m0, memory, AxiSlaveConfig(), 2);
    bench.sim.add(&master);
    bench.sim.add(&slave);
    Burst burst;
    master.to_issue.push_back(burst);
    bench.sim.reset(4);
  });
  failed += !expect_failure("axi more reads than allowed", [] {
    Bench bench;
    SparseMemory memory;
    AxiSlaveConfig config;
    config.read_latency = 100;
    config.max_reads = 4;
    AxiMaster master(bench.sim, bench.dut.m0, 1);
    AxiSlaveMem slave(bench.sim, bench.dut.m0, memory, config, 2);
    bench.sim.add(&master);
    bench.sim.add(&slave);
    for (int i = 0; i < 6; i++) {
      Burst burst;
      burst.addr = 64u * static_cast<uint64_t>(i);
      master.to_issue.push_back(burst);
    }
    bench.sim.wait_until([&] { return master.idle(); }, 2000, "reads");
  });
  failed += !expect_failure("watchdog", [] {
    Bench bench;
    bench.sim.set_watchdog(100);
    bench.sim.step(200);
  });

  failed += !expect_pass("axi-lite and apb drivers", [] {
    Bench bench;
    AxilSlave axil(bench.dut.axil, 3);
    ApbSlave apb(bench.dut.apb, 4);
    AxilDriver axil_driver(bench.sim, bench.dut.axil, 5);
    ApbDriver apb_driver(bench.sim, bench.dut.apb, 6);
    axil_driver.set_backpressure(0.5);
    apb_driver.set_backpressure(0.5);
    bench.sim.add(&axil_driver);
    bench.sim.add(&axil);
    bench.sim.add(&apb_driver);
    bench.sim.add(&apb);
    RegBus* buses[2] = {&axil_driver, &apb_driver};
    for (RegBus* bus : buses) {
      for (uint32_t addr = 0; addr < 64; addr += 4) {
        bus->write(addr, 0x1000u + addr);
      }
      for (uint32_t addr = 0; addr < 64; addr += 4) {
        const RegAccess access = bus->read(addr);
        if (access.error || access.data != 0x1000u + addr) {
          bench.sim.fail("register " + hex(addr) + " reads " + hex(access.data));
        }
      }
      if (!bus->read(0x400).error || !bus->write(0x402, 1).error) {
        bench.sim.fail("unmapped access was not reported");
      }
    }
    axil_driver.write(8, 0xaabbccdd);
    axil_driver.write(8, 0x11223344, 0x2);
    if (axil_driver.read(8).data != 0xaabb33ddu) {
      bench.sim.fail("byte strobes not passed through");
    }
  });

  failed += !expect_pass("streams", [] {
    Bench bench;
    LlrSource source(bench.sim, bench.dut.llr, 7);
    OutSink sink(bench.sim, bench.dut.out, 8);
    StreamPeer peer(bench.sim, bench.dut.llr, bench.dut.out);
    source.interleave = true;
    source.gap = 0.3;
    sink.backpressure = 0.4;
    std::vector<OutChunk> chunks;
    sink.on_chunk = [&](const OutChunk& chunk) { chunks.push_back(chunk); };
    bench.sim.add(&source);
    bench.sim.add(&sink);
    bench.sim.add(&peer);
    bench.sim.reset(3);
    Rng rng(9);
    std::map<uint32_t, std::vector<int8_t>> sent;
    for (int job = 0; job < 5; job++) {
      StreamJob stream;
      stream.tuser = llr_tuser(job, job + 3, 0x20 + job);
      stream.llrs.resize(static_cast<size_t>(rng.uniform(1, 300)));
      for (int8_t& llr : stream.llrs) {
        llr = static_cast<int8_t>(rng.uniform(-128, 127));
      }
      sent[stream.tuser] = stream.llrs;
      source.add(stream);
    }
    for (int chunk = 0; chunk < 4; chunk++) {
      OutChunk out;
      out.tag = 0x100u + static_cast<uint32_t>(chunk);
      out.queue = chunk % 2;
      out.tb_last = chunk >= 2;
      out.tb_crc_ok = chunk == 3;
      out.bytes.resize(static_cast<size_t>(rng.uniform(1, 100)), static_cast<uint8_t>(chunk));
      peer.to_send.push_back(out);
    }
    const std::deque<OutChunk> expected = peer.to_send;
    bench.sim.wait_until([&] { return source.idle() && peer.to_send.empty() && !sink.open(); }, 20000,
                         "streams");
    for (const auto& entry : sent) {
      const std::vector<int8_t>& got = peer.received[entry.first];
      if (got != entry.second) {
        bench.sim.fail("input stream bytes of tuser " + hex(entry.first) + " differ: " +
                       std::to_string(got.size()) + " received, " +
                       std::to_string(entry.second.size()) + " sent");
      }
    }
    if (chunks.size() != expected.size()) {
      bench.sim.fail("output chunks lost");
    }
    for (size_t i = 0; i < chunks.size(); i++) {
      if (chunks[i].bytes != expected[i].bytes || chunks[i].tag != expected[i].tag ||
          chunks[i].tb_last != expected[i].tb_last || chunks[i].tb_crc_ok != expected[i].tb_crc_ok) {
        bench.sim.fail("output chunk " + std::to_string(i) + " differs");
      }
    }
  });

  failed += !expect_pass("input stream, beats split before the last", [] {
    Bench bench;
    LlrSource source(bench.sim, bench.dut.llr, 7);
    OutSink sink(bench.sim, bench.dut.out, 8);
    StreamPeer peer(bench.sim, bench.dut.llr, bench.dut.out);
    source.interleave = true;
    source.split_max = 32;
    bench.sim.add(&source);
    bench.sim.add(&sink);
    bench.sim.add(&peer);
    bench.sim.reset(3);
    Rng rng(3);
    std::map<uint32_t, std::vector<int8_t>> sent;
    for (int job = 0; job < 6; job++) {
      StreamJob stream;
      stream.tuser = llr_tuser(job, job, job);
      stream.llrs.resize(job == 0 ? 56 : static_cast<size_t>(rng.uniform(1, 400)));
      for (int8_t& llr : stream.llrs) {
        llr = static_cast<int8_t>(rng.uniform(-128, 127));
      }
      if (job == 0) {
        stream.beat_llrs = {16, 32, 8};
      }
      sent[stream.tuser] = stream.llrs;
      source.add(stream);
    }
    bench.sim.wait_until([&] { return source.idle(); }, 20000, "split beats");
    bool split = false;
    for (const auto& entry : sent) {
      const std::vector<uint32_t>& keeps = peer.keeps[entry.first];
      if (peer.received[entry.first] != entry.second) {
        bench.sim.fail("input stream bytes of tuser " + hex(entry.first) + " differ");
      }
      if (peer.lasts[entry.first] != 1) {
        bench.sim.fail("tuser " + hex(entry.first) + " saw TLAST on " +
                       std::to_string(peer.lasts[entry.first]) + " beats");
      }
      for (size_t beat = 0; beat + 1 < keeps.size(); beat++) {
        split = split || keeps[beat] != 0xffffffffu;
      }
    }
    if (peer.keeps[llr_tuser(0, 0, 0)] != std::vector<uint32_t>{0xffffu, 0xffffffffu, 0xffu}) {
      bench.sim.fail("the beat sizes given with a job were not kept");
    }
    if (!split) {
      bench.sim.fail("no beat before the last was short");
    }
  });

  std::printf("%d self-test checks failed\n", failed);
  return failed == 0 ? 0 : 1;
}
