#include "gdr_sim.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "verilated.h"

namespace gdr_tb {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx",
                static_cast<unsigned long long>(value));
  return text;
}

Sim::Sim(Dut& dut, VerilatedContext* context) : dut_(dut), context_(context) {
  // assertion failures are counted here instead of stopping the model
  context_->fatalOnError(false);
  context_->errorLimit(1 << 30);
}

void Sim::step() {
  for (Agent* agent : agents_) {
    agent->drive();
  }
  dut_.write_inputs();
  dut_.eval();
  dut_.read_outputs();
  for (Agent* agent : agents_) {
    agent->sample();
  }
  dut_.clock();
  cycle_++;
  if (dut_.rst_n) {
    edges_since_release_++;
  } else {
    edges_in_reset_++;
  }

  const int errors = context_->errorCount();
  if (errors != seen_errors_) {
    assertion_failures_ += errors - seen_errors_;
    seen_errors_ = errors;
    fail("design assertion failed (see the message above)");
  }
  if (watchdog_ != 0 && cycle_ >= watchdog_) {
    watchdog_ = 0;
    dump_agents();
    fail("watchdog expired at cycle " + std::to_string(cycle_));
  }
}

void Sim::step(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) {
    step();
  }
}

void Sim::wait_until(const std::function<bool()>& done, uint64_t timeout,
                     const std::string& what) {
  const uint64_t limit = cycle_ + timeout;
  while (!done()) {
    if (cycle_ >= limit) {
      dump_agents();
      fail("timed out after " + std::to_string(timeout) + " cycles: " + what);
      return;
    }
    step();
  }
}

void Sim::assert_reset() {
  dut_.rst_n = false;
  edges_in_reset_ = 0;
  // rst_ni is asynchronous, so its fall is evaluated at once
  dut_.write_inputs();
  dut_.eval();
  for (Agent* agent : agents_) {
    agent->on_reset();
  }
}

void Sim::release_reset() {
  dut_.rst_n = true;
  edges_since_release_ = 0;
}

void Sim::reset(int cycles) {
  assert_reset();
  step(static_cast<uint64_t>(cycles));
  release_reset();
}

void Sim::fail(const std::string& what) {
  failures_++;
  std::fprintf(stderr, "FAIL at cycle %llu: %s\n",
               static_cast<unsigned long long>(cycle_), what.c_str());
  if (!keep_going_) {
    throw TestFailure(what);
  }
}

void Sim::miss(const std::string& check, const std::string& figure) {
  std::printf("MISS %s: %s\n", check.c_str(), figure.c_str());
  std::fflush(stdout);
  if (std::find(missed_checks_.begin(), missed_checks_.end(), check) == missed_checks_.end()) {
    missed_checks_.push_back(check);
  }
}

void Sim::note(const std::string& what) {
  if (verbose) {
    std::printf("[%llu] %s\n", static_cast<unsigned long long>(cycle_),
                what.c_str());
  }
}

void Sim::dump_agents() const {
  for (const Agent* agent : agents_) {
    const std::string text = agent->describe();
    if (!text.empty()) {
      std::fprintf(stderr, "  %s\n", text.c_str());
    }
  }
}

}  // namespace gdr_tb
