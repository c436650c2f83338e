#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "gdr_dut.h"

namespace gdr_tb {

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}

  uint64_t next() { return engine_(); }
  int uniform(int lo, int hi) {
    return lo + static_cast<int>(engine_() % static_cast<uint64_t>(hi - lo + 1));
  }
  double real() { return static_cast<double>(engine_() >> 11) * 0x1.0p-53; }
  bool chance(double p) { return p > 0.0 && real() < p; }
  template <class T>
  const T& pick(const std::vector<T>& items) {
    return items[engine_() % items.size()];
  }
  Rng fork() { return Rng(engine_() ^ 0x5bd1e9955bd1e995ull); }

 private:
  std::mt19937_64 engine_;
};

// Thrown to end a test with the first reason it failed
class TestFailure : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

class Sim;

// Anything that drives or watches ports. drive() runs before the inputs are
// written, sample() after the combinational settle and before the rising
// edge, so a handshake seen in sample() completes at that edge.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive() {}
  virtual void sample() {}
  // Called when rst_ni falls, so the agent drops its transfers in flight
  virtual void on_reset() {}
  virtual std::string describe() const { return std::string(); }
};

class Sim {
 public:
  Sim(Dut& dut, VerilatedContext* context);

  Dut& dut() { return dut_; }
  uint64_t cycle() const { return cycle_; }

  void add(Agent* agent) { agents_.push_back(agent); }

  void step();
  void step(uint64_t cycles);

  // Steps until done() holds, failing with what after timeout cycles
  void wait_until(const std::function<bool()>& done, uint64_t timeout,
                  const std::string& what);

  // Reset. rst_ni falls in the next drive phase and rises after cycles
  // clock edges.
  void assert_reset();
  void release_reset();
  void reset(int cycles);
  bool in_reset() const { return !dut_.rst_n; }
  // Edges since rst_ni rose, large when no reset happened recently
  uint64_t edges_since_release() const { return edges_since_release_; }
  // True while the spec keeps every ready and master valid low. The first
  // cycle of a reset is left out, because a flop whose reset net starts low
  // from random state sees no falling edge and takes its reset value only at
  // the first clock edge, unlike silicon.
  bool ports_quiet() const {
    return (in_reset() && edges_in_reset_ > 0) || (!in_reset() && edges_since_release_ < 2);
  }

  // Failure bookkeeping
  void fail(const std::string& what);
  // A measured figure outside its target. The run goes on and ends failed,
  // and the check name lets a known miss be told apart from any other failure.
  void miss(const std::string& check, const std::string& figure);
  void note(const std::string& what);
  int failures() const { return failures_; }
  const std::vector<std::string>& missed_checks() const { return missed_checks_; }
  int assertion_failures() const { return assertion_failures_; }
  void set_keep_going(bool keep) { keep_going_ = keep; }

  void set_watchdog(uint64_t limit) { watchdog_ = limit; }
  uint64_t watchdog() const { return watchdog_; }

  bool verbose = false;

 private:
  void dump_agents() const;

  Dut& dut_;
  VerilatedContext* context_;
  std::vector<Agent*> agents_;
  uint64_t cycle_ = 0;
  uint64_t edges_since_release_ = 1u << 30;
  uint64_t edges_in_reset_ = 0;
  uint64_t watchdog_ = 0;
  int failures_ = 0;
  std::vector<std::string> missed_checks_;
  int assertion_failures_ = 0;
  int seen_errors_ = 0;
  bool keep_going_ = false;
};

std::string hex(uint64_t value);

}  // namespace gdr_tb
