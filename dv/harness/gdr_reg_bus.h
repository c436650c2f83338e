#pragma once

#include <cstdint>
#include <string>

#include "gdr_bus.h"
#include "gdr_sim.h"

namespace gdr_tb {

struct RegAccess {
  uint32_t data = 0;
  bool error = false;
  uint64_t start = 0;
  uint64_t accepted = 0;
  uint64_t done = 0;
};

// Blocking register access. Each call steps the simulation until the
// response arrives.
class RegBus : public Agent {
 public:
  virtual RegAccess write(uint32_t addr, uint32_t data, uint32_t strb = 0xf) = 0;
  virtual RegAccess read(uint32_t addr) = 0;
  void set_backpressure(double p) { backpressure_ = p; }
  uint64_t timeout = 20000;

 protected:
  double backpressure_ = 0.0;
};

class AxilDriver : public RegBus {
 public:
  AxilDriver(Sim& sim, AxilBus& bus, uint64_t seed);

  RegAccess write(uint32_t addr, uint32_t data, uint32_t strb = 0xf) override;
  RegAccess read(uint32_t addr) override;

  void drive() override;
  void sample() override;
  void on_reset() override;
  std::string describe() const override;

 private:
  enum class Op { kIdle, kWrite, kRead };

  Sim& sim_;
  AxilBus& bus_;
  Rng rng_;
  Op op_ = Op::kIdle;
  uint32_t addr_ = 0;
  uint32_t data_ = 0;
  uint32_t strb_ = 0;
  bool addr_done_ = false;
  bool data_done_ = false;
  bool finished_ = false;
  int addr_delay_ = 0;
  int data_delay_ = 0;
  RegAccess result_;
};

class ApbDriver : public RegBus {
 public:
  ApbDriver(Sim& sim, ApbBus& bus, uint64_t seed);

  RegAccess write(uint32_t addr, uint32_t data, uint32_t strb = 0xf) override;
  RegAccess read(uint32_t addr) override;

  void drive() override;
  void sample() override;
  void on_reset() override;
  std::string describe() const override;

 private:
  enum class Phase { kIdle, kSetup, kAccess };

  RegAccess run(uint32_t addr, bool write, uint32_t data, uint32_t strb);

  Sim& sim_;
  ApbBus& bus_;
  Rng rng_;
  Phase phase_ = Phase::kIdle;
  bool pending_ = false;
  bool finished_ = false;
  bool write_ = false;
  uint32_t addr_ = 0;
  uint32_t data_ = 0;
  uint32_t strb_ = 0;
  int delay_ = 0;
  RegAccess result_;
};

}  // namespace gdr_tb
