#include "gdr_axi_mem.h"

#include <algorithm>
#include <cstring>
#include <sstream>

namespace gdr_tb {

void SparseMemory::write(uint64_t addr, const uint8_t* data, size_t count) {
  for (size_t i = 0; i < count;) {
    const uint64_t page = (addr + i) / kPage;
    const size_t offset = static_cast<size_t>((addr + i) % kPage);
    const size_t chunk = std::min(count - i, static_cast<size_t>(kPage) - offset);
    std::vector<uint8_t>& bytes = pages_[page];
    if (bytes.empty()) {
      bytes.assign(kPage, 0);
    }
    std::memcpy(bytes.data() + offset, data + i, chunk);
    i += chunk;
  }
}

void SparseMemory::read(uint64_t addr, uint8_t* data, size_t count) const {
  for (size_t i = 0; i < count;) {
    const uint64_t page = (addr + i) / kPage;
    const size_t offset = static_cast<size_t>((addr + i) % kPage);
    const size_t chunk = std::min(count - i, static_cast<size_t>(kPage) - offset);
    const auto found = pages_.find(page);
    if (found == pages_.end()) {
      std::memset(data + i, 0, chunk);
    } else {
      std::memcpy(data + i, found->second.data() + offset, chunk);
    }
    i += chunk;
  }
}

std::vector<uint8_t> SparseMemory::read(uint64_t addr, size_t count) const {
  std::vector<uint8_t> bytes(count);
  read(addr, bytes.data(), count);
  return bytes;
}

void SparseMemory::write_beat(uint64_t addr, const Beat& beat, uint32_t strb) {
  for (int byte = 0; byte < kBeatBytes; byte++) {
    if ((strb >> byte) & 1u) {
      const uint8_t value = static_cast<uint8_t>(beat[byte / 4] >> (8 * (byte % 4)));
      write(addr + static_cast<uint64_t>(byte), &value, 1);
    }
  }
}

Beat SparseMemory::read_beat(uint64_t addr) const {
  uint8_t bytes[kBeatBytes];
  read(addr, bytes, kBeatBytes);
  Beat beat{};
  for (int byte = 0; byte < kBeatBytes; byte++) {
    beat[byte / 4] |= static_cast<uint32_t>(bytes[byte]) << (8 * (byte % 4));
  }
  return beat;
}

void SparseMemory::write32(uint64_t addr, uint32_t value) {
  uint8_t bytes[4];
  for (int i = 0; i < 4; i++) {
    bytes[i] = static_cast<uint8_t>(value >> (8 * i));
  }
  write(addr, bytes, 4);
}

uint32_t SparseMemory::read32(uint64_t addr) const {
  uint8_t bytes[4];
  read(addr, bytes, 4);
  return static_cast<uint32_t>(bytes[0]) | (static_cast<uint32_t>(bytes[1]) << 8) |
         (static_cast<uint32_t>(bytes[2]) << 16) |
         (static_cast<uint32_t>(bytes[3]) << 24);
}

void SparseMemory::erase(uint64_t addr, size_t count) {
  const uint64_t first = (addr + kPage - 1) / kPage;
  const uint64_t last = (addr + count) / kPage;
  for (uint64_t page = first; page < last; page++) {
    pages_.erase(page);
  }
}

AxiSlaveMem::AxiSlaveMem(Sim& sim, AxiBus& bus, SparseMemory& memory,
                         const AxiSlaveConfig& config, uint64_t seed)
    : sim_(sim), bus_(bus), memory_(memory), config_(config), rng_(seed) {}

Region* AxiSlaveMem::region(const std::string& name) {
  for (Region& entry : regions_) {
    if (entry.name == name) {
      return &entry;
    }
  }
  return nullptr;
}

ErrorRule& AxiSlaveMem::add_error(const ErrorRule& rule) {
  errors_.push_back(rule);
  return errors_.back();
}

int AxiSlaveMem::errors_injected() const {
  int hits = 0;
  for (const ErrorRule& rule : errors_) {
    hits += rule.hits;
  }
  return hits;
}

Region* AxiSlaveMem::find_region(uint64_t addr) {
  for (Region& entry : regions_) {
    if (addr >= entry.lo && addr < entry.hi) {
      return &entry;
    }
  }
  return nullptr;
}

uint32_t AxiSlaveMem::match_error(bool write, uint64_t addr, bool beat) {
  for (ErrorRule& rule : errors_) {
    if (rule.write != write || rule.beat != beat || addr < rule.lo || addr >= rule.hi) {
      continue;
    }
    rule.seen++;
    if (rule.seen > rule.skip && (rule.count < 0 || rule.hits < rule.count)) {
      rule.hits++;
      return rule.resp;
    }
  }
  return kRespOkay;
}

void AxiSlaveMem::on_reset() {
  reads_.clear();
  writes_.clear();
  early_w_.clear();
  read_current_ = -1;
  write_current_ = -1;
  ar_waiting_ = false;
  aw_waiting_ = false;
  w_waiting_ = false;
  r_taken_ = false;
  b_taken_ = false;
  bus_.rvalid = false;
  bus_.bvalid = false;
}

int AxiSlaveMem::choose_read() {
  if (!config_.interleave && read_current_ >= 0) {
    return read_current_;
  }
  std::vector<int> ready;
  std::vector<uint32_t> ids_seen;
  for (size_t i = 0; i < reads_.size(); i++) {
    const ReadBurst& burst = reads_[i];
    if (std::find(ids_seen.begin(), ids_seen.end(), burst.id) != ids_seen.end()) {
      continue;
    }
    ids_seen.push_back(burst.id);
    if (burst.ready_at <= sim_.cycle()) {
      ready.push_back(static_cast<int>(i));
    }
  }
  if (ready.empty()) {
    return -1;
  }
  return ready[rng_.next() % ready.size()];
}

int AxiSlaveMem::choose_write() {
  std::vector<int> ready;
  std::vector<uint32_t> ids_seen;
  for (size_t i = 0; i < writes_.size(); i++) {
    const WriteBurst& burst = writes_[i];
    if (std::find(ids_seen.begin(), ids_seen.end(), burst.id) != ids_seen.end()) {
      continue;
    }
    ids_seen.push_back(burst.id);
    if (burst.complete && burst.ready_at <= sim_.cycle()) {
      ready.push_back(static_cast<int>(i));
    }
  }
  if (ready.empty()) {
    return -1;
  }
  return ready[rng_.next() % ready.size()];
}

void AxiSlaveMem::drive() {
  if (sim_.in_reset()) {
    bus_.arready = false;
    bus_.awready = false;
    bus_.wready = false;
    bus_.rvalid = false;
    bus_.bvalid = false;
    return;
  }
  const double p = config_.backpressure;
  bus_.arready = !rng_.chance(p);
  bus_.awready = !rng_.chance(p);
  bus_.wready = !rng_.chance(p);

  if (r_taken_) {
    bus_.rvalid = false;
    r_taken_ = false;
  }
  if (b_taken_) {
    bus_.bvalid = false;
    b_taken_ = false;
  }

  // read data: a presented beat stays until taken
  if (!bus_.rvalid && !rng_.chance(p)) {
    const int index = choose_read();
    if (index >= 0) {
      ReadBurst& burst = reads_[static_cast<size_t>(index)];
      read_current_ = index;
      bus_.rvalid = true;
      bus_.rid = burst.id;
      bus_.rdata = burst.data[static_cast<size_t>(burst.sent)];
      bus_.rresp = burst.beat_resp[static_cast<size_t>(burst.sent)];
      bus_.rlast = burst.sent + 1 == burst.beats;
    }
  }

  if (!bus_.bvalid && !rng_.chance(p)) {
    const int index = choose_write();
    if (index >= 0) {
      write_current_ = index;
      bus_.bvalid = true;
      bus_.bid = writes_[static_cast<size_t>(index)].id;
      bus_.bresp = writes_[static_cast<size_t>(index)].resp;
    }
  }
}

void AxiSlaveMem::check_address(bool write, uint32_t id, uint64_t addr,
                                uint32_t len, uint32_t size, uint32_t burst,
                                uint32_t lock, uint32_t cache, uint32_t prot,
                                uint32_t qos) {
  const std::string what = config_.name + (write ? " AW" : " AR") + " id " +
                           std::to_string(id) + " addr " + hex(addr) + " len " +
                           std::to_string(len);
  if (size != 5) {
    sim_.fail(what + ": AxSIZE " + std::to_string(size) + ", expected 5");
  }
  if (burst != 1) {
    sim_.fail(what + ": AxBURST " + std::to_string(burst) + ", expected INCR");
  }
  if (len > 31) {
    sim_.fail(what + ": burst longer than 32 beats");
  }
  if ((addr % kBeatBytes) != 0) {
    sim_.fail(what + ": address not 32-byte aligned");
  }
  if ((addr & 0xfffu) + (static_cast<uint64_t>(len) + 1) * kBeatBytes > 4096) {
    sim_.fail(what + ": burst crosses a 4 KiB boundary");
  }
  if (lock != 0 || cache != 0 || prot != 0 || qos != 0) {
    sim_.fail(what + ": AxLOCK " + std::to_string(lock) + ", AxCACHE " + std::to_string(cache) +
              ", AxPROT " + std::to_string(prot) + ", AxQOS " + std::to_string(qos) +
              ", all must be zero");
  }
  if (!regions_.empty()) {
    const uint64_t end = addr + (static_cast<uint64_t>(len) + 1) * kBeatBytes - 1;
    Region* first = find_region(addr);
    Region* last = find_region(end);
    if (first == nullptr || first != last) {
      sim_.fail(what + ": burst outside the buffers the test set up");
    } else if (write ? !first->writable : !first->readable) {
      sim_.fail(what + ": burst into " + first->name + ", which the design must not " +
                (write ? "write" : "read"));
    } else if (write) {
      first->write_bursts++;
      first->write_beats += len + 1;
    } else {
      first->read_bursts++;
      first->read_beats += len + 1;
    }
  }
}

void AxiSlaveMem::accept_ar() {
  check_address(false, bus_.arid, bus_.araddr, bus_.arlen, bus_.arsize,
                bus_.arburst, bus_.arlock, bus_.arcache, bus_.arprot,
                bus_.arqos);
  ReadBurst burst;
  burst.id = bus_.arid;
  burst.addr = bus_.araddr;
  burst.beats = static_cast<int>(bus_.arlen) + 1;
  const int jitter = config_.backpressure > 0.0
                         ? rng_.uniform(0, std::max(1, config_.read_latency / 8))
                         : 0;
  burst.ready_at = sim_.cycle() + static_cast<uint64_t>(config_.read_latency + jitter);
  burst.resp = match_error(false, burst.addr);
  // data is taken when the address is accepted, so a read never sees a
  // write that has not been acknowledged
  for (int beat = 0; beat < burst.beats; beat++) {
    const uint64_t addr = burst.addr + static_cast<uint64_t>(beat) * kBeatBytes;
    const uint32_t beat_resp = burst.resp == kRespOkay ? match_error(false, addr, true) : burst.resp;
    burst.beat_resp.push_back(beat_resp);
    if (beat_resp == kRespOkay) {
      burst.data.push_back(memory_.read_beat(addr));
    } else {
      Beat junk;
      for (uint32_t& word : junk) {
        word = static_cast<uint32_t>(rng_.next());
      }
      burst.data.push_back(junk);
    }
  }
  if (on_read) {
    on_read(burst.addr, burst.beats, burst.resp);
    for (int beat = 0; beat < burst.beats && burst.resp == kRespOkay; beat++) {
      if (burst.beat_resp[static_cast<size_t>(beat)] != kRespOkay) {
        on_read(burst.addr + static_cast<uint64_t>(beat) * kBeatBytes, 1,
                burst.beat_resp[static_cast<size_t>(beat)]);
      }
    }
  }
  reads_.push_back(burst);
  max_reads_seen_ = std::max(max_reads_seen_, static_cast<int>(reads_.size()));
  if (static_cast<int>(reads_.size()) > config_.max_reads) {
    sim_.fail(config_.name + ": more than " + std::to_string(config_.max_reads) +
              " reads outstanding");
  }
}

void AxiSlaveMem::accept_aw() {
  check_address(true, bus_.awid, bus_.awaddr, bus_.awlen, bus_.awsize,
                bus_.awburst, bus_.awlock, bus_.awcache, bus_.awprot,
                bus_.awqos);
  WriteBurst burst;
  burst.id = bus_.awid;
  burst.addr = bus_.awaddr;
  burst.beats = static_cast<int>(bus_.awlen) + 1;
  burst.resp = match_error(true, burst.addr);
  writes_.push_back(burst);
  max_writes_seen_ = std::max(max_writes_seen_, static_cast<int>(writes_.size()));
  if (static_cast<int>(writes_.size()) > config_.max_writes) {
    sim_.fail(config_.name + ": more than " + std::to_string(config_.max_writes) +
              " writes outstanding");
  }
  while (!early_w_.empty()) {
    bool attached = false;
    for (WriteBurst& pending : writes_) {
      if (!pending.complete) {
        attached = true;
        break;
      }
    }
    if (!attached) {
      break;
    }
    const WriteBeat beat = early_w_.front();
    early_w_.pop_front();
    attach_beat(beat);
  }
}

void AxiSlaveMem::attach_beat(const WriteBeat& beat) {
  for (WriteBurst& burst : writes_) {
    if (burst.complete) {
      continue;
    }
    burst.data.push_back(beat);
    const bool last = static_cast<int>(burst.data.size()) == burst.beats;
    if (beat.last != last) {
      sim_.fail(config_.name + ": WLAST " + (beat.last ? "set" : "clear") +
                " on beat " + std::to_string(burst.data.size()) + " of a " +
                std::to_string(burst.beats) + "-beat burst at " + hex(burst.addr));
    }
    if (last) {
      finish_write(burst);
    }
    return;
  }
  early_w_.push_back(beat);
  if (early_w_.size() > 64) {
    sim_.fail(config_.name + ": more than 64 write beats ahead of their address");
  }
}

void AxiSlaveMem::finish_write(WriteBurst& burst) {
  burst.complete = true;
  const int jitter = config_.backpressure > 0.0
                         ? rng_.uniform(0, std::max(1, config_.write_latency / 8))
                         : 0;
  burst.ready_at = sim_.cycle() + static_cast<uint64_t>(config_.write_latency + jitter);
}

void AxiSlaveMem::accept_w() {
  WriteBeat beat;
  beat.data = bus_.wdata;
  beat.strb = bus_.wstrb;
  beat.last = bus_.wlast;
  write_beats_++;
  attach_beat(beat);
}

void AxiSlaveMem::retire_b() {
  const size_t index = static_cast<size_t>(write_current_);
  WriteBurst burst = writes_[index];
  writes_.erase(writes_.begin() + static_cast<long>(index));
  write_current_ = -1;
  for (int beat = 0; beat < burst.beats; beat++) {
    const WriteBeat& data = burst.data[static_cast<size_t>(beat)];
    AxiWriteEvent event;
    event.addr = burst.addr + static_cast<uint64_t>(beat) * kBeatBytes;
    event.data = data.data;
    event.strb = data.strb;
    event.error = burst.resp != kRespOkay;
    if (!event.error) {
      memory_.write_beat(event.addr, data.data, data.strb);
    }
    if (on_write) {
      on_write(event);
    }
  }
}

void AxiSlaveMem::check_stable() {
  if (ar_waiting_) {
    if (!bus_.arvalid) {
      sim_.fail(config_.name + ": ARVALID dropped before ARREADY");
    } else if (bus_.arid != held_.arid || bus_.araddr != held_.araddr ||
               bus_.arlen != held_.arlen) {
      sim_.fail(config_.name + ": AR payload changed while waiting for ARREADY");
    }
  }
  if (aw_waiting_) {
    if (!bus_.awvalid) {
      sim_.fail(config_.name + ": AWVALID dropped before AWREADY");
    } else if (bus_.awid != held_.awid || bus_.awaddr != held_.awaddr ||
               bus_.awlen != held_.awlen) {
      sim_.fail(config_.name + ": AW payload changed while waiting for AWREADY");
    }
  }
  if (w_waiting_) {
    if (!bus_.wvalid) {
      sim_.fail(config_.name + ": WVALID dropped before WREADY");
    } else if (bus_.wdata != held_.wdata || bus_.wstrb != held_.wstrb ||
               bus_.wlast != held_.wlast) {
      sim_.fail(config_.name + ": W payload changed while waiting for WREADY");
    }
  }
}

void AxiSlaveMem::sample() {
  if (sim_.ports_quiet()) {
    if (bus_.arvalid || bus_.awvalid || bus_.wvalid || bus_.rready || bus_.bready) {
      std::string high;
      high += bus_.arvalid ? " ARVALID" : "";
      high += bus_.awvalid ? " AWVALID" : "";
      high += bus_.wvalid ? " WVALID" : "";
      high += bus_.rready ? " RREADY" : "";
      high += bus_.bready ? " BREADY" : "";
      sim_.fail(config_.name + ":" + high + " high " +
                (sim_.in_reset() ? "in reset" : "in the two cycles after reset"));
    }
  }
  if (sim_.in_reset()) {
    return;
  }
  check_stable();

  if (bus_.arvalid && bus_.arready) {
    accept_ar();
  }
  if (bus_.awvalid && bus_.awready) {
    accept_aw();
  }
  if (bus_.wvalid && bus_.wready) {
    accept_w();
  }

  if (bus_.rvalid && bus_.rready) {
    ReadBurst& burst = reads_[static_cast<size_t>(read_current_)];
    burst.sent++;
    read_beats_++;
    if (burst.sent == burst.beats) {
      reads_.erase(reads_.begin() + read_current_);
      read_current_ = -1;
    }
    r_taken_ = true;
  }
  if (bus_.bvalid && bus_.bready) {
    retire_b();
    b_taken_ = true;
  }

  ar_waiting_ = bus_.arvalid && !bus_.arready;
  aw_waiting_ = bus_.awvalid && !bus_.awready;
  w_waiting_ = bus_.wvalid && !bus_.wready;
  held_.arid = bus_.arid;
  held_.araddr = bus_.araddr;
  held_.arlen = bus_.arlen;
  held_.awid = bus_.awid;
  held_.awaddr = bus_.awaddr;
  held_.awlen = bus_.awlen;
  held_.wdata = bus_.wdata;
  held_.wstrb = bus_.wstrb;
  held_.wlast = bus_.wlast;
}

std::string AxiSlaveMem::describe() const {
  std::ostringstream text;
  text << config_.name << ": " << reads_.size() << " reads and " << writes_.size()
       << " writes outstanding, " << early_w_.size() << " early W beats, "
       << read_beats_ << " R beats and " << write_beats_ << " W beats so far";
  return text.str();
}

}  // namespace gdr_tb
