// Random stimulus for a proof wrapper: every stimulus bit is random in every
// cycle and reset is asserted now and then, so the wrapper's properties run
// as concurrent assertions in Verilator on the same environment as the proof.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "verilated.h"
#include PROVE_HEADER

#include "../coverage/gdr_coverage.h"

namespace {

template <typename T>
void randomize(T& value, std::mt19937_64& rng) {
  value = static_cast<T>(rng());
}

template <std::size_t N>
void randomize(VlWide<N>& value, std::mt19937_64& rng) {
  for (std::size_t word = 0; word < N; word++) value[word] = static_cast<uint32_t>(rng());
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<PROVE_TOP>(context.get());

  uint64_t cycles = 200000;
  uint64_t seed = 1;
  if (const char* arg = context->commandArgsPlusMatch("cycles=")) cycles = std::strtoull(arg + 8, nullptr, 10);
  if (const char* arg = context->commandArgsPlusMatch("seed=")) seed = std::strtoull(arg + 6, nullptr, 10);
  std::mt19937_64 rng(seed);

  uint64_t resets = 0;
  top->clk_i = 0;
  top->rst_ni = 0;
  randomize(top->stim_i, rng);
  top->eval();
  for (uint64_t cycle = 0; cycle < cycles && !context->gotFinish(); cycle++) {
    // reset for the first cycles, then in about one cycle of 4,096
    const bool reset = cycle < 2 || (rng() & 4095) == 0;
    resets += reset && cycle >= 2;
    top->rst_ni = !reset;
    randomize(top->stim_i, rng);
    top->eval();
    context->timeInc(1);
    top->clk_i = 1;
    top->eval();
    context->timeInc(1);
    top->clk_i = 0;
    top->eval();
  }
  top->final();
  gdr_write_coverage(context.get());
  std::printf("%s: %llu cycles, %llu resets under traffic, seed %llu\n", PROVE_NAME,
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(resets),
              static_cast<unsigned long long>(seed));
  return 0;
}
