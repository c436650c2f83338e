#include "gdr_reg_bus.h"

#include <sstream>

namespace gdr_tb {

AxilDriver::AxilDriver(Sim& sim, AxilBus& bus, uint64_t seed)
    : sim_(sim), bus_(bus), rng_(seed) {}

RegAccess AxilDriver::write(uint32_t addr, uint32_t data, uint32_t strb) {
  op_ = Op::kWrite;
  addr_ = addr;
  data_ = data;
  strb_ = strb;
  addr_done_ = false;
  data_done_ = false;
  finished_ = false;
  addr_delay_ = backpressure_ > 0.0 ? rng_.uniform(0, 2) : 0;
  data_delay_ = backpressure_ > 0.0 ? rng_.uniform(0, 2) : 0;
  result_ = RegAccess();
  result_.start = sim_.cycle();
  sim_.wait_until([this] { return finished_; }, timeout,
                  "AXI-Lite write to " + hex(addr));
  op_ = Op::kIdle;
  return result_;
}

RegAccess AxilDriver::read(uint32_t addr) {
  op_ = Op::kRead;
  addr_ = addr;
  addr_done_ = false;
  data_done_ = true;
  finished_ = false;
  addr_delay_ = backpressure_ > 0.0 ? rng_.uniform(0, 2) : 0;
  result_ = RegAccess();
  result_.start = sim_.cycle();
  sim_.wait_until([this] { return finished_; }, timeout,
                  "AXI-Lite read of " + hex(addr));
  op_ = Op::kIdle;
  return result_;
}

void AxilDriver::on_reset() {
  if (op_ != Op::kIdle && !finished_) {
    result_.error = true;
    finished_ = true;
  }
}

void AxilDriver::drive() {
  bus_.awvalid = false;
  bus_.wvalid = false;
  bus_.arvalid = false;
  if (sim_.in_reset()) {
    bus_.bready = false;
    bus_.rready = false;
    return;
  }
  bus_.bready = !rng_.chance(backpressure_);
  bus_.rready = !rng_.chance(backpressure_);
  if (finished_) {
    return;
  }
  if (op_ == Op::kWrite) {
    if (!addr_done_) {
      if (addr_delay_ > 0) {
        addr_delay_--;
      } else {
        bus_.awvalid = true;
        bus_.awaddr = addr_;
      }
    }
    if (!data_done_) {
      if (data_delay_ > 0) {
        data_delay_--;
      } else {
        bus_.wvalid = true;
        bus_.wdata = data_;
        bus_.wstrb = strb_;
      }
    }
  } else if (op_ == Op::kRead && !addr_done_) {
    if (addr_delay_ > 0) {
      addr_delay_--;
    } else {
      bus_.arvalid = true;
      bus_.araddr = addr_;
    }
  }
}

void AxilDriver::sample() {
  if (sim_.ports_quiet() && (bus_.awready || bus_.wready || bus_.arready)) {
    sim_.fail("AXI-Lite: a ready output is high in reset or in the two cycles after it");
  }
  if (sim_.in_reset()) {
    return;
  }
  const bool write_open = op_ == Op::kWrite && !finished_ && addr_done_ && data_done_;
  const bool read_open = op_ == Op::kRead && !finished_ && addr_done_;
  if (bus_.bvalid && !write_open) {
    sim_.fail("AXI-Lite: BVALID without a write in progress");
  }
  if (bus_.rvalid && !read_open) {
    sim_.fail("AXI-Lite: RVALID without a read in progress");
  }

  if (bus_.bvalid && bus_.bready && write_open) {
    result_.error = bus_.bresp != kRespOkay;
    result_.done = sim_.cycle();
    finished_ = true;
  }
  if (bus_.rvalid && bus_.rready && read_open) {
    result_.data = bus_.rdata;
    result_.error = bus_.rresp != kRespOkay;
    result_.done = sim_.cycle();
    finished_ = true;
  }
  if (bus_.awvalid && bus_.awready) {
    addr_done_ = true;
    result_.accepted = sim_.cycle();
  }
  if (bus_.wvalid && bus_.wready) {
    data_done_ = true;
  }
  if (bus_.arvalid && bus_.arready) {
    addr_done_ = true;
    result_.accepted = sim_.cycle();
  }
}

std::string AxilDriver::describe() const {
  if (op_ == Op::kIdle || finished_) {
    return std::string();
  }
  std::ostringstream text;
  text << "AXI-Lite " << (op_ == Op::kWrite ? "write " : "read ") << hex(addr_)
       << (addr_done_ ? ", address taken" : ", address waiting")
       << (data_done_ ? "" : ", data waiting");
  return text.str();
}

ApbDriver::ApbDriver(Sim& sim, ApbBus& bus, uint64_t seed)
    : sim_(sim), bus_(bus), rng_(seed) {}

RegAccess ApbDriver::run(uint32_t addr, bool write, uint32_t data, uint32_t strb) {
  pending_ = true;
  finished_ = false;
  write_ = write;
  addr_ = addr;
  data_ = data;
  strb_ = write ? strb : 0;
  delay_ = backpressure_ > 0.0 ? rng_.uniform(0, 2) : 0;
  result_ = RegAccess();
  result_.start = sim_.cycle();
  sim_.wait_until([this] { return finished_; }, timeout,
                  std::string("APB ") + (write ? "write to " : "read of ") + hex(addr));
  pending_ = false;
  return result_;
}

RegAccess ApbDriver::write(uint32_t addr, uint32_t data, uint32_t strb) {
  return run(addr, true, data, strb);
}

RegAccess ApbDriver::read(uint32_t addr) { return run(addr, false, 0, 0); }

void ApbDriver::on_reset() {
  phase_ = Phase::kIdle;
  if (pending_ && !finished_) {
    result_.error = true;
    finished_ = true;
  }
}

void ApbDriver::drive() {
  if (sim_.in_reset()) {
    bus_.psel = false;
    bus_.penable = false;
    return;
  }
  if (phase_ == Phase::kIdle && pending_ && !finished_) {
    if (delay_ > 0) {
      delay_--;
    } else {
      phase_ = Phase::kSetup;
    }
  }
  switch (phase_) {
    case Phase::kIdle:
      bus_.psel = false;
      bus_.penable = false;
      break;
    case Phase::kSetup:
      bus_.psel = true;
      bus_.penable = false;
      bus_.paddr = addr_;
      bus_.pwrite = write_;
      bus_.pwdata = data_;
      bus_.pstrb = strb_;
      break;
    case Phase::kAccess:
      bus_.psel = true;
      bus_.penable = true;
      break;
  }
}

void ApbDriver::sample() {
  if (sim_.ports_quiet() && bus_.pready && bus_.psel) {
    sim_.fail("APB: PREADY high in reset or in the two cycles after it");
  }
  if (sim_.in_reset()) {
    return;
  }
  if (phase_ == Phase::kSetup) {
    phase_ = Phase::kAccess;
    result_.accepted = sim_.cycle();
  } else if (phase_ == Phase::kAccess && bus_.pready) {
    result_.data = bus_.prdata;
    result_.error = bus_.pslverr;
    result_.done = sim_.cycle();
    finished_ = true;
    phase_ = Phase::kIdle;
  }
}

std::string ApbDriver::describe() const {
  if (!pending_ || finished_) {
    return std::string();
  }
  return std::string("APB ") + (write_ ? "write to " : "read of ") + hex(addr_) +
         " waiting for PREADY";
}

}  // namespace gdr_tb
