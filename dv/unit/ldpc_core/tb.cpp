#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vgdr_ldpc_core.h"
#include "gdr_encoder.h"
#include "gdr_model.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

#ifndef TB_LANES
#error "TB_LANES must be defined"
#endif

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kBanks = 3;
constexpr int kPostW = 8;
constexpr uint64_t kIdleLimit = 200000;
constexpr double kLlrScale = 2.0;

struct Case {
  std::string name;
  int bg = 1;
  int zc = 2;
  int kprime = 0;
  int layers = 4;
  int iter_limit = 1;
  bool et_en = false;
  double snr_db = 0.0;
  uint32_t seed = 0;
  std::vector<uint8_t> word;  // empty when py3gpp could not encode it
};

struct Job {
  std::string name;
  int bg = 1;
  int zc = 2;
  int ils = 0;
  int layers = 4;
  int cols = 0;
  int info_cols = 0;
  int iter_limit = 1;
  bool et_en = false;
  int jid = 0;
  int out_slot = 0;
  std::vector<int> posterior;  // cols * zc
  gdr::DecodeResult expect;
  int mismatches = 0;
  int cycles = 0;
};

std::vector<std::string> split_words(const std::string& line) {
  std::vector<std::string> words;
  std::istringstream stream(line);
  std::string word;
  while (stream >> word) {
    words.push_back(word);
  }
  return words;
}

std::vector<Case> read_cases(const std::string& cases_path,
                             const std::string& words_path) {
  std::vector<Case> cases;
  std::ifstream file(cases_path);
  if (!file) {
    throw std::runtime_error("cannot open " + cases_path);
  }
  std::string line;
  while (std::getline(file, line)) {
    line = line.substr(0, line.find('#'));
    std::vector<std::string> f = split_words(line);
    if (f.empty()) {
      continue;
    }
    if (f.size() != 9) {
      throw std::runtime_error("bad case line: " + line);
    }
    Case c;
    c.name = f[0];
    c.bg = std::stoi(f[1]);
    c.zc = std::stoi(f[2]);
    c.kprime = std::stoi(f[3]);
    c.layers = std::stoi(f[4]);
    c.iter_limit = std::stoi(f[5]);
    c.et_en = std::stoi(f[6]) != 0;
    c.snr_db = std::stod(f[7]);
    c.seed = static_cast<uint32_t>(std::stoul(f[8]));
    cases.push_back(c);
  }

  std::ifstream words(words_path);
  if (!words) {
    throw std::runtime_error("cannot open " + words_path);
  }
  size_t index = 0;
  while (std::getline(words, line)) {
    std::vector<std::string> f = split_words(line);
    if (f.empty()) {
      continue;
    }
    if (index >= cases.size() || f.size() != 2 || f[0] != cases[index].name) {
      throw std::runtime_error("codeword file does not follow the case list");
    }
    if (f[1] != "-") {
      for (char bit : f[1]) {
        cases[index].word.push_back(bit == '1' ? 1 : 0);
      }
    }
    index++;
  }
  if (index != cases.size()) {
    throw std::runtime_error("codeword file is short");
  }
  return cases;
}

// Box-Muller over mt19937, so the noise is the same on every host
class Noise {
 public:
  explicit Noise(uint32_t seed) : engine_(seed) {}
  double gaussian() {
    if (have_spare_) {
      have_spare_ = false;
      return spare_;
    }
    double u1 = 0.0;
    do {
      u1 = static_cast<double>(engine_()) / 4294967296.0;
    } while (u1 <= 0.0);
    const double u2 = static_cast<double>(engine_()) / 4294967296.0;
    const double radius = std::sqrt(-2.0 * std::log(u1));
    spare_ = radius * std::sin(2.0 * M_PI * u2);
    have_spare_ = true;
    return radius * std::cos(2.0 * M_PI * u2);
  }
  uint32_t next() { return engine_(); }

 private:
  std::mt19937 engine_;
  bool have_spare_ = false;
  double spare_ = 0.0;
};

Job make_job(const Case& c, int jid) {
  const gdr::BaseGraph& graph = gdr::base_graph(c.bg);
  Job job;
  job.name = c.name;
  job.bg = c.bg;
  job.zc = c.zc;
  job.ils = gdr::lifting_set_index(c.zc);
  job.layers = c.layers;
  job.cols = graph.kb + c.layers;
  job.info_cols = (c.kprime + c.zc - 1) / c.zc;
  job.iter_limit = c.iter_limit;
  job.et_en = c.et_en;
  job.jid = jid & 0x1ff;
  job.out_slot = jid % 32;

  const int k = graph.kb * c.zc;
  std::vector<uint8_t> word = c.word;
  if (word.empty()) {
    Noise bits(c.seed ^ 0x5a5a5a5au);
    std::vector<uint8_t> info(k, 0);
    for (int b = 0; b < c.kprime; b++) {
      info[b] = bits.next() & 1u;
    }
    word = gdr::ldpc_encode(c.bg, c.zc, info);
  }
  if (static_cast<int>(word.size()) != graph.cols * c.zc) {
    throw std::runtime_error(c.name + ": codeword length");
  }
  if (!gdr::syndrome_ok(c.bg, c.zc, word, graph.rows)) {
    throw std::runtime_error(c.name + ": input is not a codeword");
  }

  // 6-bit channel values, loaded as initial posteriors
  Noise noise(c.seed);
  const double rate =
      static_cast<double>(c.kprime) / ((job.cols - 2) * c.zc);
  const double sigma2 = 1.0 / (2.0 * rate * std::pow(10.0, c.snr_db / 10.0));
  const double scale = kLlrScale * 2.0 / sigma2;
  job.posterior.assign(job.cols * c.zc, 0);
  for (int b = 0; b < job.cols * c.zc; b++) {
    const double y = (word[b] ? -1.0 : 1.0) + std::sqrt(sigma2) * noise.gaussian();
    int llr = static_cast<int>(std::lround(y * scale));
    llr = gdr::sat6(llr);
    if (b < 2 * c.zc) {
      llr = 0;
    } else if (b >= c.kprime && b < k) {
      llr = gdr::kPostMax;
    }
    job.posterior[b] = llr;
  }

  gdr::DecodeInput input;
  input.bg = c.bg;
  input.zc = c.zc;
  input.ils = job.ils;
  input.layers = c.layers;
  input.iter_limit = c.iter_limit;
  input.et_en = c.et_en;
  input.posterior = job.posterior;
  job.expect = gdr::decode_cb(input);
  return job;
}

enum class BankState { kFree, kLoading, kLoaded, kDecoding, kReadout };

class Bench {
 public:
  Bench(uint32_t seed, double ready_rate, double load_rate)
      : random_(seed), ready_rate_(ready_rate), load_rate_(load_rate) {
    top_ = std::make_unique<Vgdr_ldpc_core>();
    top_->clk_i = 0;
    top_->rst_ni = 0;
    clear_inputs();
    top_->eval();
    for (int i = 0; i < 4; i++) {
      tick();
    }
    top_->rst_ni = 1;
    top_->eval();
  }

  ~Bench() { top_->final(); gdr_write_coverage(top_->contextp()); }

  // runs every job to its readout; returns the number of mismatches
  int run(std::vector<Job>& jobs, uint64_t reset_at_cycle) {
    for (size_t i = 0; i < jobs.size(); i++) {
      waiting_.push_back(static_cast<int>(i));
    }
    jobs_ = &jobs;
    finished_ = 0;
    uint64_t idle = 0;
    bool reset_done = (reset_at_cycle == 0);
    while (finished_ < jobs.size()) {
      if (!reset_done && cycle_ >= reset_at_cycle && decoding_ >= 0) {
        mid_traffic_reset();
        reset_done = true;
      }
      const uint64_t before = events_;
      step();
      idle = (events_ == before) ? idle + 1 : 0;
      if (idle > kIdleLimit) {
        std::printf("error: no progress for %llu cycles at cycle %llu\n",
                    static_cast<unsigned long long>(kIdleLimit),
                    static_cast<unsigned long long>(cycle_));
        return errors_ + 1;
      }
    }
    return errors_;
  }

  uint64_t cycle() const { return cycle_; }

 private:
  void clear_inputs() {
    top_->load_valid_i = 0;
    top_->load_bank_i = 0;
    top_->load_col_i = 0;
    top_->load_zero_i = 0;
    for (int w = 0; w < (kLanes * kPostW + 31) / 32; w++) {
      top_->load_data_i[w] = 0;
    }
    top_->start_valid_i = 0;
    top_->start_bank_i = 0;
    top_->start_job_i = 0;
    top_->rd_ready_i = 0;
  }

  void tick() {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    cycle_++;
  }

  bool chance(double rate) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(random_) < rate;
  }

  static uint64_t pack_job(const Job& job) {
    uint64_t v = 0;
    v |= static_cast<uint64_t>(job.out_slot & 0x1f) << 0;
    v |= static_cast<uint64_t>(job.info_cols & 0x7f) << 5;
    v |= static_cast<uint64_t>(job.et_en ? 1 : 0) << 12;
    v |= static_cast<uint64_t>(job.iter_limit & 0x1f) << 13;
    v |= static_cast<uint64_t>(job.cols & 0x7f) << 18;
    v |= static_cast<uint64_t>(job.layers & 0x3f) << 25;
    v |= static_cast<uint64_t>(job.zc & 0x1ff) << 31;
    v |= static_cast<uint64_t>(job.ils & 0x7) << 40;
    v |= static_cast<uint64_t>(job.bg == 2 ? 1 : 0) << 43;
    v |= static_cast<uint64_t>(job.jid & 0x1ff) << 44;
    return v;
  }

  void mismatch(Job& job, const std::string& what) {
    if (job.mismatches < 4) {
      std::printf("mismatch %s: %s\n", job.name.c_str(), what.c_str());
    }
    job.mismatches++;
  }

  // reset in the middle of a decode; interrupted jobs are run again
  void mid_traffic_reset() {
    std::printf("reset at cycle %llu\n", static_cast<unsigned long long>(cycle_));
    clear_inputs();
    top_->rst_ni = 0;
    top_->eval();
    for (int i = 0; i < 3; i++) {
      tick();
    }
    top_->rst_ni = 1;
    top_->eval();
    std::deque<int> again;
    for (int bank = 0; bank < kBanks; bank++) {
      if (bank_state_[bank] != BankState::kFree) {
        again.push_back(bank_job_[bank]);
      }
      bank_state_[bank] = BankState::kFree;
      bank_job_[bank] = -1;
    }
    std::sort(again.begin(), again.end());
    for (auto it = again.rbegin(); it != again.rend(); ++it) {
      waiting_.push_front(*it);
    }
    loaded_.clear();
    readout_.clear();
    load_order_.clear();
    loading_bank_ = -1;
    freed_expected_ = -1;
    decoding_ = -1;
    start_pending_ = false;
    read_col_ = 0;
    events_++;
  }

  void step() {
    std::vector<Job>& jobs = *jobs_;
    clear_inputs();

    // pick a bank to load
    if (loading_bank_ < 0 && !waiting_.empty()) {
      for (int bank = 0; bank < kBanks; bank++) {
        if (bank_state_[bank] == BankState::kFree) {
          loading_bank_ = bank;
          bank_state_[bank] = BankState::kLoading;
          bank_job_[bank] = waiting_.front();
          waiting_.pop_front();
          const Job& job = jobs[bank_job_[bank]];
          load_order_.clear();
          for (int col = 0; col < job.cols; col++) {
            load_order_.push_back(col);
          }
          std::shuffle(load_order_.begin(), load_order_.end(), random_);
          break;
        }
      }
    }

    // one column per cycle, all-zero columns by flag
    if (loading_bank_ >= 0 && chance(load_rate_)) {
      const Job& job = jobs[bank_job_[loading_bank_]];
      const int col = load_order_.back();
      load_order_.pop_back();
      bool zero = true;
      for (int l = 0; l < job.zc; l++) {
        zero = zero && job.posterior[col * job.zc + l] == 0;
      }
      top_->load_valid_i = 1;
      top_->load_bank_i = loading_bank_;
      top_->load_col_i = col;
      top_->load_zero_i = zero ? 1 : 0;
      for (int l = 0; l < job.zc && !zero; l++) {
        const uint32_t byte = static_cast<uint8_t>(job.posterior[col * job.zc + l]);
        top_->load_data_i[(l * kPostW) / 32] |= byte << ((l * kPostW) % 32);
      }
      events_++;
      if (load_order_.empty()) {
        bank_state_[loading_bank_] = BankState::kLoaded;
        loaded_.push_back(loading_bank_);
        loading_bank_ = -1;
      }
    }

    // start the oldest loaded bank, holding the request until accepted
    if (!start_pending_ && !loaded_.empty() && chance(0.5)) {
      start_pending_ = true;
    }
    if (start_pending_) {
      const int bank = loaded_.front();
      top_->start_valid_i = 1;
      top_->start_bank_i = bank;
      top_->start_job_i = pack_job(jobs[bank_job_[bank]]);
    }
    top_->rd_ready_i = chance(ready_rate_) ? 1 : 0;
    top_->eval();

    const bool start_fire = top_->start_valid_i && top_->start_ready_o;
    const bool rd_fire = top_->rd_valid_o && top_->rd_ready_i;

    // a start can be accepted in the cycle of the done pulse
    if (top_->done_valid_o) {
      check_done();
      events_++;
    }

    if (start_fire) {
      const int bank = loaded_.front();
      loaded_.pop_front();
      bank_state_[bank] = BankState::kDecoding;
      decoding_ = bank;
      start_pending_ = false;
      events_++;
    }

    if (rd_fire) {
      check_readout();
      events_++;
    }

    if (top_->bank_free_valid_o) {
      const int bank = top_->bank_free_o;
      if (bank_state_[bank] != BankState::kReadout || freed_expected_ != bank) {
        std::printf("error: unexpected bank_free for bank %d\n", bank);
        errors_++;
      } else {
        bank_state_[bank] = BankState::kFree;
        finished_++;
      }
      freed_expected_ = -1;
      events_++;
    }

    tick();
  }

  void check_done() {
    std::vector<Job>& jobs = *jobs_;
    const uint64_t done = top_->done_o;
    const int cycles = static_cast<int>(done & 0xfffff);
    const bool converged = ((done >> 20) & 1) != 0;
    const int iterations = static_cast<int>((done >> 21) & 0x1f);
    const int out_slot = static_cast<int>((done >> 26) & 0x1f);
    const int bank = static_cast<int>((done >> 31) & 0x3);
    const int jid = static_cast<int>((done >> 33) & 0x1ff);
    if (decoding_ < 0 || bank != decoding_) {
      std::printf("error: done for bank %d, decoding %d\n", bank, decoding_);
      errors_++;
      return;
    }
    Job& job = jobs[bank_job_[bank]];
    job.cycles = cycles;
    if (jid != job.jid || out_slot != job.out_slot) {
      mismatch(job, "done identity");
    }
    if (iterations != job.expect.iterations) {
      mismatch(job, "iterations " + std::to_string(iterations) + " expected " +
                        std::to_string(job.expect.iterations));
    }
    if (converged != job.expect.converged) {
      mismatch(job, "converged " + std::to_string(converged) + " expected " +
                        std::to_string(job.expect.converged));
    }
    bank_state_[bank] = BankState::kReadout;
    readout_.push_back(bank);
    decoding_ = -1;
  }

  void check_readout() {
    std::vector<Job>& jobs = *jobs_;
    if (readout_.empty()) {
      std::printf("error: readout with no finished job\n");
      errors_++;
      return;
    }
    const int bank = readout_.front();
    Job& job = jobs[bank_job_[bank]];
    const int col = top_->rd_col_o;
    const bool last = top_->rd_last_o != 0;
    if (top_->rd_slot_o != static_cast<uint32_t>(job.out_slot) || col != read_col_) {
      mismatch(job, "readout order at column " + std::to_string(read_col_));
    }
    if (last != (read_col_ == job.info_cols - 1)) {
      mismatch(job, "readout last flag");
    }
    int wrong = 0;
    for (int l = 0; l < kLanes; l++) {
      const int bit = (top_->rd_bits_o[l / 32] >> (l % 32)) & 1;
      const int want = (l < job.zc) ? job.expect.hard[read_col_ * job.zc + l] : 0;
      wrong += (bit != want) ? 1 : 0;
    }
    if (wrong != 0) {
      mismatch(job, "column " + std::to_string(read_col_) + ": " +
                        std::to_string(wrong) + " hard bits differ");
    }
    read_col_++;
    if (last) {
      readout_.pop_front();
      read_col_ = 0;
      freed_expected_ = bank;
    }
  }

  std::unique_ptr<Vgdr_ldpc_core> top_;
  std::mt19937 random_;
  double ready_rate_;
  double load_rate_;
  uint64_t cycle_ = 0;
  uint64_t events_ = 0;
  int errors_ = 0;
  size_t finished_ = 0;
  std::vector<Job>* jobs_ = nullptr;
  std::deque<int> waiting_;
  std::deque<int> loaded_;
  std::deque<int> readout_;
  std::vector<int> load_order_;
  BankState bank_state_[kBanks] = {BankState::kFree, BankState::kFree, BankState::kFree};
  int bank_job_[kBanks] = {-1, -1, -1};
  int loading_bank_ = -1;
  int decoding_ = -1;
  bool start_pending_ = false;
  int read_col_ = 0;
  int freed_expected_ = -1;
};

int run_cases(const std::string& cases_path, const std::string& words_path,
              uint32_t seed) {
  std::vector<Case> cases = read_cases(cases_path, words_path);
  std::vector<Job> jobs;
  int jid = 1;
  for (const Case& c : cases) {
    if (c.zc > kLanes) {
      continue;
    }
    jobs.push_back(make_job(c, jid++));
  }
  if (jobs.empty()) {
    std::printf("unit-ldpc_core: no case fits LANES=%d\n", kLanes);
    return 1;
  }

  // a second pass with full readout rate and no load gaps, reset in its middle
  std::vector<Job> replay = jobs;
  Bench bench(seed, 0.6, 0.8);
  int errors = bench.run(jobs, 0);
  Bench fast(seed + 1, 1.0, 1.0);
  errors += fast.run(replay, 3000);

  int mismatches = errors;
  int converged = 0;
  for (const std::vector<Job>* list : {&jobs, &replay}) {
    for (const Job& job : *list) {
      mismatches += job.mismatches;
      converged += job.expect.converged ? 1 : 0;
    }
  }
  for (const Job& job : jobs) {
    std::printf("  %-18s bg%d zc %3d layers %2d iter %2d/%2d et %d conv %d cycles %6d %s\n",
                job.name.c_str(), job.bg, job.zc, job.layers, job.expect.iterations,
                job.iter_limit, job.et_en ? 1 : 0, job.expect.converged ? 1 : 0, job.cycles,
                job.mismatches == 0 ? "ok" : "MISMATCH");
  }
  const int total = static_cast<int>(jobs.size() + replay.size());
  std::printf("unit-ldpc_core: %d cases, %d mismatches (LANES=%d, %d converged, %llu cycles)\n",
              total, mismatches, kLanes, converged,
              static_cast<unsigned long long>(bench.cycle() + fast.cycle()));
  return mismatches == 0 ? 0 : 1;
}

// cycles per iteration with early termination off, Zc = 384
int run_cycles(uint32_t seed) {
  if (kLanes < 384) {
    std::printf("cycles-engine: needs the 384-lane build\n");
    return 1;
  }
  constexpr int kShortIters = 2;
  constexpr int kLongIters = 6;
  int misses = 0;
  int mismatches = 0;
  for (int bg = 1; bg <= 2; bg++) {
    const gdr::BaseGraph& graph = gdr::base_graph(bg);
    for (int layers = 4; layers <= graph.rows; layers++) {
      std::vector<Job> jobs;
      for (int iters : {kShortIters, kLongIters}) {
        Case c;
        c.name = "cycles";
        c.bg = bg;
        c.zc = 384;
        c.kprime = graph.kb * c.zc;
        c.layers = layers;
        c.iter_limit = iters;
        c.et_en = false;
        c.snr_db = 1.0;
        c.seed = seed + static_cast<uint32_t>(bg * 100 + layers);
        jobs.push_back(make_job(c, static_cast<int>(jobs.size()) + 1));
      }
      Bench bench(seed, 1.0, 1.0);
      if (bench.run(jobs, 0) != 0) {
        std::printf("cycles-engine: run failed for bg%d layers %d\n", bg, layers);
        return 1;
      }
      for (const Job& job : jobs) {
        mismatches += job.mismatches;
      }
      const double per_iter =
          static_cast<double>(jobs[1].cycles - jobs[0].cycles) / (kLongIters - kShortIters);
      const int circulants = graph.edges_in_rows(layers);
      const double target = 1.15 * circulants;
      const bool met = per_iter <= target;
      misses += met ? 0 : 1;
      std::printf("cycles-engine: bg%d layers %2d circulants %3d cycles/iter %7.2f "
                  "target %6.1f ratio %.3f %s\n",
                  bg, layers, circulants, per_iter, target, per_iter / circulants,
                  met ? "met" : "MISS");
    }
  }
  std::printf("cycles-engine: %d misses against 1.15 x circulants, %d result mismatches\n",
              misses, mismatches);
  return (misses == 0 && mismatches == 0) ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string cases_path;
  std::string words_path;
  bool cycles = false;
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg == "--cases" && i + 1 < argc) {
      cases_path = argv[++i];
    } else if (arg == "--codewords" && i + 1 < argc) {
      words_path = argv[++i];
    } else if (arg == "--cycles") {
      cycles = true;
    } else if (arg == "--seed" && i + 1 < argc) {
      seed = static_cast<uint32_t>(std::stoul(argv[++i]));
    }
  }
  try {
    if (cycles) {
      return run_cycles(seed);
    }
    if (cases_path.empty() || words_path.empty()) {
      std::printf("usage: %s --cases FILE --codewords FILE | --cycles\n", argv[0]);
      return 1;
    }
    return run_cases(cases_path, words_path, seed);
  } catch (const std::exception& error) {
    std::printf("unit-ldpc_core: error: %s\n", error.what());
    return 1;
  }
}
