#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vgdr_circ_shifter.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

#if !defined(TB_LANES) || !defined(TB_WIDTH) || !defined(TB_STAGES)
#error "TB_LANES, TB_WIDTH and TB_STAGES must match the verilated parameters"
#endif

namespace {

constexpr unsigned kLanes = TB_LANES;
constexpr unsigned kWidth = TB_WIDTH;
constexpr unsigned kStages = TB_STAGES;
constexpr unsigned kMask = (1u << kWidth) - 1u;
constexpr unsigned kWords = (kLanes * kWidth + 31) / 32;

struct Job {
  unsigned zc;
  unsigned shift;
  std::vector<uint32_t> lanes;
};

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;

  void expect(bool ok, const char* what, uint64_t cycle) {
    ++checks;
    if (ok) return;
    if (mismatches < 10) std::printf("mismatch at cycle %llu: %s\n", (unsigned long long)cycle, what);
    ++mismatches;
  }
};

// lifting sizes a * 2^j of TS 38.212 table 5.3.2-1, up to 384
std::vector<unsigned> lifting_sizes() {
  std::vector<unsigned> sizes;
  for (unsigned base : {2u, 3u, 5u, 7u, 9u, 11u, 13u, 15u}) {
    for (unsigned zc = base; zc <= 384; zc *= 2) sizes.push_back(zc);
  }
  std::sort(sizes.begin(), sizes.end());
  return sizes;
}

std::vector<uint32_t> rotate(const Job& job) {
  std::vector<uint32_t> out(kLanes, 0);
  for (unsigned lane = 0; lane < job.zc; ++lane) out[lane] = job.lanes[(lane + job.shift) % job.zc];
  return out;
}

void pack(const std::vector<uint32_t>& lanes, uint32_t* words) {
  std::memset(words, 0, kWords * sizeof(uint32_t));
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    for (unsigned bit = 0; bit < kWidth; ++bit) {
      unsigned pos = lane * kWidth + bit;
      if ((lanes[lane] >> bit) & 1u) words[pos / 32] |= 1u << (pos % 32);
    }
  }
}

std::vector<uint32_t> unpack(const uint32_t* words) {
  std::vector<uint32_t> lanes(kLanes, 0);
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    for (unsigned bit = 0; bit < kWidth; ++bit) {
      unsigned pos = lane * kWidth + bit;
      lanes[lane] |= ((words[pos / 32] >> (pos % 32)) & 1u) << bit;
    }
  }
  return lanes;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vgdr_circ_shifter>(context.get());

  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  std::mt19937_64 rng(seed);
  auto pick = [&](unsigned limit) { return unsigned(rng() % limit); };

  // job list
  std::vector<Job> jobs;
  auto add_job = [&](unsigned zc, unsigned shift) {
    Job job{zc, shift, std::vector<uint32_t>(kLanes)};
    for (auto& value : job.lanes) value = unsigned(rng()) & kMask;
    jobs.push_back(std::move(job));
  };
  for (unsigned zc : lifting_sizes()) {
    if (zc > kLanes) continue;
    // a shift equal to zc is accepted and means no rotation
    if (zc <= 64) {
      for (unsigned shift = 0; shift <= zc; ++shift) add_job(zc, shift);
    } else {
      add_job(zc, 0);
      add_job(zc, zc - 1);
      add_job(zc, zc);
      for (int i = 0; i < 64; ++i) add_job(zc, pick(zc));
    }
  }
  for (int i = 0; i < 256; ++i) {
    unsigned zc = 1 + pick(kLanes);
    add_job(zc, pick(zc));
  }
  std::shuffle(jobs.begin(), jobs.end(), rng);

  Stats stats;
  uint64_t cycle = 0;
  std::deque<int> pipe(kStages, -1);
  uint32_t words[kWords];

  auto drive = [&](int index) {
    if (index >= 0) {
      const Job& job = jobs[size_t(index)];
      dut->valid_i = 1;
      dut->zc_i = job.zc;
      dut->shift_i = job.shift;
      pack(job.lanes, words);
    } else {
      // idle cycles carry junk that must not reach the output
      dut->valid_i = 0;
      dut->zc_i = pick(512);
      dut->shift_i = pick(512);
      for (auto& word : words) word = uint32_t(rng());
      if (kLanes * kWidth % 32) words[kWords - 1] &= (1u << (kLanes * kWidth % 32)) - 1u;
    }
    for (unsigned w = 0; w < kWords; ++w) dut->data_i[w] = words[w];
  };

  auto check_output = [&]() {
    int expected = pipe.front();
    stats.expect(dut->valid_o == (expected >= 0), "valid_o latency", cycle);
    if (expected < 0 || !dut->valid_o) return;
    for (unsigned w = 0; w < kWords; ++w) words[w] = dut->data_o[w];
    const Job& job = jobs[size_t(expected)];
    bool ok = unpack(words) == rotate(job);
    char what[96];
    std::snprintf(what, sizeof what, "data for zc %u shift %u", job.zc, job.shift);
    stats.expect(ok, what, cycle);
  };

  // one clock, where the output seen before the edge belongs to the job issued kStages edges earlier
  auto step = [&](int index, bool in_reset) {
    drive(index);
    dut->clk_i = 0;
    dut->eval();
    if (!in_reset) check_output();
    dut->clk_i = 1;
    dut->eval();
    context->timeInc(1);
    pipe.pop_front();
    pipe.push_back(in_reset ? -1 : index);
    ++cycle;
  };

  auto reset = [&](unsigned cycles) {
    dut->rst_ni = 0;
    dut->eval();
    std::fill(pipe.begin(), pipe.end(), -1);
    stats.expect(!dut->valid_o, "valid_o clears on reset", cycle);
    for (unsigned i = 0; i < cycles; ++i) {
      step(i % 2 ? 0 : -1, true);
      stats.expect(!dut->valid_o, "valid_o low in reset", cycle);
    }
    dut->clk_i = 0;
    dut->eval();
    dut->rst_ni = 1;
    dut->eval();
  };

  dut->clk_i = 0;
  dut->rst_ni = 1;
  dut->eval();
  reset(4);

  // back to back, then with gaps, a reset in mid-traffic between them
  size_t next = 0;
  size_t half = jobs.size() / 2;
  while (next < half) step(int(next++), false);
  reset(3);
  while (next < jobs.size()) {
    if (pick(4) == 0) {
      step(-1, false);
    } else {
      step(int(next++), false);
    }
  }
  for (unsigned i = 0; i < kStages + 2; ++i) step(-1, false);

  dut->final();
  gdr_write_coverage(dut->contextp());
  if (context->gotError()) {
    std::printf("assertion failed in the design\n");
    ++stats.mismatches;
  }
  std::printf("LANES %u, WIDTH %u, STAGES %u, seed %llu, %zu jobs\n", kLanes, kWidth, kStages,
              (unsigned long long)seed, jobs.size());
  std::printf("unit-circ_shifter: %llu checks, %llu mismatches\n", (unsigned long long)stats.checks,
              (unsigned long long)stats.mismatches);
  return stats.checks == 0 || stats.mismatches != 0 ? 1 : 0;
}
