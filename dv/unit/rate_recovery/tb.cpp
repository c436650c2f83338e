#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_rate_recovery.h"
#include "gdr_basegraph.h"
#include "gdr_ratematch.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

#ifndef TB_LANES
#error "TB_LANES must match the verilated LANES parameter"
#endif

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kPostW = 8;
constexpr int kFlushQueue = 15;
constexpr int kPageWords = 64;
constexpr int kWordLlrs = 42;

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;

  bool expect(bool ok, const std::string& what) {
    ++checks;
    if (!ok) {
      if (mismatches < 20) std::printf("mismatch: %s\n", what.c_str());
      ++mismatches;
    }
    return ok;
  }
};

Stats stats;
const bool debug = std::getenv("TB_DEBUG") != nullptr;

// one code block as the parser and the harq manager would hand it over
struct Job {
  int index = 0;
  unsigned jid = 0;
  gdr::CbGeometry geom;
  int rv = 0;
  int qm = 1;
  int e = 0;
  std::vector<int8_t> llrs;
  gdr::HarqAction act = gdr::HarqAction::kNone;
  gdr::CbSoft stored;
  unsigned mask = 0;
  int stored_cols = 0;
  int k0 = 0;
  int tx_cols = 0;
  int engine = 0;
  int bank = 0;
  int out_slot = 0;
  int iter_limit = 1;
  bool et_en = false;
  bool flushed = false;
  std::string name;

  // expected results
  gdr::DecodeInput post;
  gdr::CbSoft after;
  std::vector<uint8_t> touched;
  bool has_py3gpp = false;
  std::vector<int> py3gpp;  // recovered sum per position, kFillerMark for a filler
};

constexpr int kFillerMark = 1 << 20;

// wide-signal helpers
template <typename W>
void set_bits(W& wide, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u)
      wide[bit / 32] |= mask;
    else
      wide[bit / 32] &= ~mask;
  }
}

template <typename W>
uint32_t get_bits(const W& wide, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    value |= ((wide[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

int sext(uint32_t value, int width) {
  int v = static_cast<int>(value & ((1u << width) - 1));
  if (v & (1 << (width - 1))) v -= (1 << width);
  return v;
}

int div_ceil(int a, int b) { return (a + b - 1) / b; }

// expected values: the reference model, and py3gpp where a case file gives it
void build_expected(Job& job) {
  const gdr::Recovered fresh = gdr::rate_recover(job.geom, job.rv, job.qm, job.llrs);
  job.tx_cols = gdr::active_columns(job.geom, fresh.highest);
  job.k0 = gdr::k0(job.geom.bg, job.rv, job.geom.ncb, job.geom.zc);
  const gdr::Combined combined = gdr::combine(
      job.geom, fresh, job.act, job.act == gdr::HarqAction::kCombine ? &job.stored : nullptr);
  job.post = gdr::initial_posterior(job.geom, combined, job.iter_limit, job.et_en);
  job.touched = combined.touched;
  job.after = job.stored;
  if (job.after.written.empty()) job.after.reset(job.geom.pages());
  gdr::write_back(job.geom, combined, job.after);
}

struct Generator {
  std::mt19937 rng;
  unsigned next_slot[16] = {};
  int count = 0;

  explicit Generator(unsigned seed) : rng(seed) {}

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

  unsigned new_jid(int queue) {
    unsigned slot = next_slot[queue]++ % 32;
    return (static_cast<unsigned>(queue) << 5) | slot;
  }

  Job make(int bg, int zc, int filler, int ncb, int rv, int qm, int e, gdr::HarqAction act,
           const std::string& name) {
    Job job;
    job.index = count++;
    job.name = name;
    job.geom.bg = bg;
    job.geom.zc = zc;
    job.geom.ils = gdr::lifting_set_index(zc);
    job.geom.ncb = ncb;
    job.geom.filler = filler;
    job.rv = rv;
    job.qm = qm;
    job.e = e;
    job.act = act;
    const int queue = uniform(0, 15);
    job.jid = new_jid(queue);
    job.flushed = (queue == kFlushQueue);
    job.engine = uniform(0, 1);
    job.bank = uniform(0, 2);
    job.out_slot = uniform(0, 31);
    job.iter_limit = uniform(1, 31);
    job.et_en = uniform(0, 1) != 0;
    job.llrs.resize(e);
    for (auto& llr : job.llrs) llr = static_cast<int8_t>(uniform(-31, 31));

    // stored soft bits: random written pages, zeros at fillers and past ncb
    if (act == gdr::HarqAction::kCombine) {
      job.stored.reset(job.geom.pages());
      const int pattern = uniform(0, 3);
      for (int p = 0; p < job.geom.pages(); p++) {
        bool written = pattern == 0 ? true : pattern == 1 ? false : uniform(0, 1) != 0;
        if (!written) continue;
        job.mask |= 1u << p;
        job.stored.written[p] = 1;
        for (int i = 0; i < gdr::kHarqPageLlrs; i++) {
          int j = p * gdr::kHarqPageLlrs + i;
          if (j < ncb && !job.geom.is_filler(j)) job.stored.value[j] = uniform(-31, 31);
        }
      }
      // column of the last position below ncb of the highest written page
      for (int p = job.geom.pages() - 1; p >= 0; p--) {
        if (job.mask & (1u << p)) {
          int last = std::min((p + 1) * gdr::kHarqPageLlrs, ncb) - 1;
          job.stored_cols = (last + 2 * zc) / zc;
          break;
        }
      }
    }
    build_expected(job);
    return job;
  }

  Job random_job(const std::string& name) {
    std::vector<int> sizes;
    for (int z : gdr::lifting_sizes())
      if (z <= kLanes) sizes.push_back(z);
    const int bg = uniform(1, 2);
    const int zc = sizes[uniform(0, static_cast<int>(sizes.size()) - 1)];
    const int kb = bg == 1 ? 22 : 10;
    const int n = (bg == 1 ? 66 : 50) * zc;
    int filler = 0;
    const int fill_kind = uniform(0, 3);
    const int fill_max = std::min(kb * zc - 3 * zc, 2687);
    if (fill_kind == 1) filler = uniform(0, std::min(fill_max, 3 * zc));
    if (fill_kind == 2) filler = zc * uniform(0, std::max(0, fill_max / zc));
    if (fill_kind == 3) filler = uniform(0, fill_max);
    const int ncb = uniform(0, 1) ? n : uniform((kb + 2) * zc, n);
    const int rv = uniform(0, 3);
    const int qms[5] = {1, 2, 4, 6, 8};
    const int qm = qms[uniform(0, 4)];
    const int span = ncb - filler;
    const int kinds = uniform(0, 9);
    int e;
    if (kinds < 3)
      e = uniform(1, std::max(1, span / 2));
    else if (kinds < 6)
      e = uniform(span / 2, span + span / 4);
    else if (kinds < 9)
      e = uniform(span, 4 * span);
    else
      e = uniform(4 * span, 32 * span);
    e = std::min(e, std::min(32 * span, 131064));
    e = std::max(qm, e / qm * qm);
    const gdr::HarqAction acts[3] = {gdr::HarqAction::kNone, gdr::HarqAction::kCombine,
                                     gdr::HarqAction::kAppend};
    return make(bg, zc, filler, ncb, rv, qm, e, acts[uniform(0, 2)], name);
  }
};

std::vector<Job> load_py3gpp(const std::string& path, Generator& gen) {
  std::vector<Job> jobs;
  std::ifstream in(path);
  if (!in) {
    stats.expect(false, "py3gpp case file " + path + " is missing");
    return jobs;
  }
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    std::istringstream fields(line);
    int bg, zc, filler, n, rv, qm, e;
    fields >> bg >> zc >> filler >> n >> rv >> qm >> e;
    if (zc > kLanes) continue;
    std::vector<int8_t> llrs(e);
    for (auto& llr : llrs) {
      int v;
      fields >> v;
      llr = static_cast<int8_t>(v);
    }
    std::vector<int> values(n);
    for (auto& v : values) {
      std::string token;
      fields >> token;
      v = token == "f" ? kFillerMark : std::stoi(token);
    }
    Job job = gen.make(bg, zc, filler, n, rv, qm, e,
                       gen.uniform(0, 1) ? gdr::HarqAction::kNone : gdr::HarqAction::kAppend,
                       "py3gpp");
    job.llrs = llrs;
    build_expected(job);
    job.has_py3gpp = true;
    job.py3gpp = values;
    jobs.push_back(job);
  }
  return jobs;
}

class Bench {
 public:
  Bench(std::vector<Job> jobs, unsigned seed, int ready_percent, int gap_percent)
      : jobs_(std::move(jobs)), rng_(seed), ready_percent_(ready_percent),
        gap_percent_(gap_percent) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_rate_recovery>(context_.get());
    for (size_t i = 0; i < jobs_.size(); i++) dispatch_queue_.push_back(static_cast<int>(i));
  }

  ~Bench() {
    top_->final();
    gdr_write_coverage(context_.get());
  }

  // stops in mid-traffic, resets the block and starts over with a new job list
  void interrupt(uint64_t cycles, std::vector<Job> next) {
    reset();
    for (uint64_t i = 0; i < cycles; i++) step();
    jobs_ = std::move(next);
    dispatch_queue_.clear();
    for (size_t i = 0; i < jobs_.size(); i++) dispatch_queue_.push_back(static_cast<int>(i));
    disp_offer_ = true;
    pool_order_.clear();
    pool_job_ = -1;
    pool_beat_ = 0;
    beat_offer_ = false;
    pf_queue_.clear();
    pf_header_sent_ = false;
    pf_offer_ = false;
    load_order_.clear();
    loads_.clear();
    loaded_done_ = 0;
    wb_order_.clear();
    wb_beat_ = 0;
    wb_done_ = 0;
    skip_reset_ = true;
    top_->rst_ni = 0;
    for (int i = 0; i < 3; i++) tick();
    top_->rst_ni = 1;
  }

  bool run(uint64_t max_cycles) {
    if (!skip_reset_) reset();
    uint64_t idle = 0;
    while (cycle_ < max_cycles) {
      step();
      if (loaded_done_ == jobs_.size() && wb_done_ == jobs_.size()) break;
      idle++;
    }
    for (int i = 0; i < 8; i++) step();
    bool finished = loaded_done_ == jobs_.size() && wb_done_ == jobs_.size();
    stats.expect(finished, "all jobs loaded and written back (" + std::to_string(loaded_done_) +
                               " loaded, " + std::to_string(wb_done_) + " written back of " +
                               std::to_string(jobs_.size()) + ")");
    return finished;
  }

  uint64_t cycles() const { return cycle_; }
  uint64_t beats() const { return beats_; }
  uint64_t in_job_stalls() const { return in_job_stalls_; }
  uint64_t load_cycles() const { return load_cycles_; }
  uint64_t load_llrs() const { return load_llrs_; }

 private:
  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(int percent) { return uniform(0, 99) < percent; }

  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_ni = 1;
    top_->eval();
  }

  void tick() {
    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }

  void drive_dispatch() {
    if (!disp_offer_ && !dispatch_queue_.empty() && !chance(gap_percent_)) disp_offer_ = true;
    top_->disp_valid_i = disp_offer_;
    if (!disp_offer_) return;
    const Job& job = jobs_[dispatch_queue_.front()];
    top_->disp_jid_i = job.jid;
    top_->disp_bg_i = job.geom.bg == 1 ? 0 : 1;
    top_->disp_zc_i = job.geom.zc;
    top_->disp_ils_i = job.geom.ils;
    top_->disp_qm_i = job.qm;
    top_->disp_rv_i = job.rv;
    top_->disp_e_i = job.e;
    top_->disp_ncb_i = job.geom.ncb;
    top_->disp_k0_i = job.k0;
    top_->disp_filler_start_i = job.geom.filler_start();
    top_->disp_filler_i = job.geom.filler;
    top_->disp_kprime_i = job.geom.kprime();
    top_->disp_tx_cols_i = job.tx_cols;
    top_->disp_cb_pages_i = job.geom.pages();
    top_->disp_beats_i = div_ceil(job.e, 32);
    top_->disp_iter_limit_i = job.iter_limit;
    top_->disp_et_en_i = job.et_en;
    top_->disp_engine_i = job.engine;
    top_->disp_bank_i = job.bank;
    top_->disp_out_slot_i = job.out_slot;
    top_->disp_harq_act_i = job.act == gdr::HarqAction::kNone      ? 0
                            : job.act == gdr::HarqAction::kCombine ? 1
                                                                   : 2;
    top_->disp_stored_cols_i = job.stored_cols;
  }

  void drive_pool() {
    top_->req_ready_i = pool_job_ < 0 && chance(70);
    if (pool_job_ >= 0 && !beat_offer_ && !chance(gap_percent_)) beat_offer_ = true;
    top_->rd_valid_i = beat_offer_;
    if (!beat_offer_) return;
    const Job& job = jobs_[pool_job_];
    for (int i = 0; i < 32; i++) {
      int k = pool_beat_ * 32 + i;
      uint32_t v = k < job.e ? static_cast<uint32_t>(job.llrs[k]) & 63u : 0u;
      set_bits(top_->rd_data_i, 6 * i, 6, v);
    }
    top_->rd_last_i = (pool_beat_ + 1 == div_ceil(job.e, 32));
  }

  void drive_prefetch() {
    top_->hdr_valid_i = 0;
    top_->pf_valid_i = 0;
    if (pf_queue_.empty()) return;
    const Job& job = jobs_[pf_queue_.front()];
    if (!pf_header_sent_) {
      if (!pf_offer_ && !chance(gap_percent_)) pf_offer_ = true;
      top_->hdr_valid_i = pf_offer_;
      top_->hdr_jid_i = job.jid;
      top_->hdr_written_i = job.mask;
      return;
    }
    if (!pf_offer_ && !chance(gap_percent_)) pf_offer_ = true;
    top_->pf_valid_i = pf_offer_;
    int page = pf_pages_[pf_word_ / kPageWords];
    int word = pf_word_ % kPageWords;
    for (int i = 0; i < 8; i++) top_->pf_data_i[i] = 0;
    for (int i = 0; i < kWordLlrs; i++) {
      int j = page * gdr::kHarqPageLlrs + word * kWordLlrs + i;
      set_bits(top_->pf_data_i, 6 * i, 6, static_cast<uint32_t>(job.stored.value[j]) & 63u);
    }
  }

  void step() {
    drive_dispatch();
    drive_pool();
    drive_prefetch();
    top_->wb_ready_i = chance(ready_percent_);
    top_->flush_active_i = 1u << kFlushQueue;
    top_->eval();

    const bool disp_fire = top_->disp_valid_i && top_->disp_ready_o;
    const bool req_fire = top_->req_valid_o && top_->req_ready_i;
    const bool beat_fire = top_->rd_valid_i && top_->rd_ready_o;
    const bool hdr_fire = top_->hdr_valid_i && top_->hdr_ready_o;
    const bool pf_fire = top_->pf_valid_i && top_->pf_ready_o;
    const bool wb_fire = top_->wb_valid_o && top_->wb_ready_i;
    const unsigned req_jid = top_->req_jid_o;

    if (top_->req_valid_o) requested_ = true;
    if (top_->rd_valid_i && top_->rd_ready_o) beats_++;
    if (pool_job_ >= 0 && pool_beat_ > 0 && !(top_->rd_valid_i && top_->rd_ready_o)) in_job_stalls_++;
    for (int e = 0; e < 2; e++) {
      if ((top_->load_valid_o >> e) & 1u) {
        if (!load_active_) load_first_ = cycle_;
        load_active_ = true;
        load_last_ = cycle_;
      }
    }
    capture_loads();
    if (top_->loaded_valid_o) check_loaded();
    if (wb_fire) check_wb();

    tick();
    cycle_++;

    if (disp_fire && debug) {
      const Job& job = jobs_[dispatch_queue_.front()];
      std::printf("%llu dispatch #%d %s bg%d zc%d f%d ncb%d rv%d qm%d e%d act%d mask%x\n",
                  (unsigned long long)cycle_, job.index, job.name.c_str(), job.geom.bg,
                  job.geom.zc, job.geom.filler, job.geom.ncb, job.rv, job.qm, job.e,
                  static_cast<int>(job.act), job.mask);
    }
    if (disp_fire) {
      pf_queue_.push_back(dispatch_queue_.front());
      pool_order_.push_back(dispatch_queue_.front());
      load_order_.push_back(dispatch_queue_.front());
      wb_order_.push_back(dispatch_queue_.front());
      dispatch_queue_.pop_front();
      disp_offer_ = false;
    }
    if (req_fire) {
      stats.expect(!pool_order_.empty() && jobs_[pool_order_.front()].jid == req_jid,
                   "pool request follows dispatch order");
      if (!pool_order_.empty()) {
        pool_job_ = pool_order_.front();
        pool_order_.pop_front();
        pool_beat_ = 0;
      }
    }
    if (beat_fire) {
      beat_offer_ = false;
      pool_beat_++;
      if (pool_beat_ == div_ceil(jobs_[pool_job_].e, 32)) pool_job_ = -1;
    }
    if (hdr_fire) {
      pf_offer_ = false;
      pf_header_sent_ = true;
      pf_pages_.clear();
      const Job& job = jobs_[pf_queue_.front()];
      for (int p = 0; p < 10; p++)
        if (job.mask & (1u << p)) pf_pages_.push_back(p);
      pf_word_ = 0;
      if (pf_pages_.empty()) next_prefetch();
    }
    if (pf_fire) {
      pf_offer_ = false;
      pf_word_++;
      if (pf_word_ == static_cast<int>(pf_pages_.size()) * kPageWords) next_prefetch();
    }
  }

  void next_prefetch() {
    pf_queue_.pop_front();
    pf_header_sent_ = false;
  }

  void capture_loads() {
    for (int e = 0; e < 2; e++) {
      if (!((top_->load_valid_o >> e) & 1u)) continue;
      if (!stats.expect(!load_order_.empty(), "load with no job in phase b")) continue;
      const Job& job = jobs_[load_order_.front()];
      const int bank = (top_->load_bank_o >> (2 * e)) & 3u;
      const int col = (top_->load_col_o >> (7 * e)) & 127u;
      const bool zero = (top_->load_zero_o >> e) & 1u;
      stats.expect(e == job.engine && bank == job.bank,
                   job.name + ": load on the job's engine and bank");
      if (loads_.empty()) loads_.assign(68, std::vector<int>());
      if (!stats.expect(col < 68 && loads_[col].empty(), job.name + ": column " +
                                                              std::to_string(col) +
                                                              " loaded once")) {
        continue;
      }
      std::vector<int> lanes(kLanes, 0);
      if (!zero) {
        for (int l = 0; l < kLanes; l++) {
          uint32_t raw = e == 0 ? get_bits(top_->load_data0_o, kPostW * l, kPostW)
                                : get_bits(top_->load_data1_o, kPostW * l, kPostW);
          lanes[l] = sext(raw, kPostW);
        }
      }
      loads_[col] = lanes;
    }
  }

  void check_loaded() {
    if (!stats.expect(!load_order_.empty(), "loaded pulse with no job")) return;
    const Job& job = jobs_[load_order_.front()];
    const gdr::DecodeInput& post = job.post;
    const int kb = job.geom.kb();
    const int cols = kb + post.layers;
    const int zc = job.geom.zc;
    const std::string tag = job.name + " #" + std::to_string(job.index);
    if (debug) std::printf("%llu loaded #%d\n", (unsigned long long)cycle_, job.index);

    stats.expect(top_->loaded_engine_o == static_cast<unsigned>(job.engine) &&
                     top_->loaded_bank_o == static_cast<unsigned>(job.bank),
                 tag + ": loaded engine and bank");
    stats.expect(top_->loaded_jid_o == job.jid, tag + ": loaded jid");
    stats.expect(top_->loaded_cols_o == static_cast<unsigned>(cols),
                 tag + ": cols " + std::to_string(top_->loaded_cols_o) + " expected " +
                     std::to_string(cols));
    stats.expect(top_->loaded_layers_o == static_cast<unsigned>(post.layers), tag + ": layers");
    stats.expect(top_->loaded_info_cols_o ==
                     static_cast<unsigned>(div_ceil(job.geom.kprime(), zc)),
                 tag + ": info columns");
    stats.expect(top_->loaded_zc_o == static_cast<unsigned>(zc) &&
                     top_->loaded_ils_o == static_cast<unsigned>(job.geom.ils) &&
                     top_->loaded_bg_o == static_cast<unsigned>(job.geom.bg == 1 ? 0 : 1),
                 tag + ": geometry");
    stats.expect(top_->loaded_iter_limit_o == static_cast<unsigned>(job.iter_limit) &&
                     top_->loaded_et_en_o == static_cast<unsigned>(job.et_en) &&
                     top_->loaded_out_slot_o == static_cast<unsigned>(job.out_slot),
                 tag + ": job fields");

    if (loads_.empty()) loads_.assign(68, std::vector<int>());
    int bad = 0;
    int bad_py = 0;
    for (int c = 0; c < 68; c++) {
      const bool active = c < cols;
      if (!active) {
        stats.expect(loads_[c].empty(), tag + ": no load beyond the active columns");
        continue;
      }
      if (!stats.expect(!loads_[c].empty(), tag + ": column " + std::to_string(c) + " loaded")) {
        continue;
      }
      for (int l = 0; l < kLanes; l++) {
        int want = l < zc ? post.posterior[c * zc + l] : 0;
        if (loads_[c][l] != want) {
          if (bad < 3)
            std::printf("  %s col %d lane %d: got %d want %d\n", tag.c_str(), c, l, loads_[c][l],
                        want);
          bad++;
        }
        if (job.has_py3gpp && l < zc && c * zc + l >= 2 * zc) {
          int j = c * zc + l - 2 * zc;
          int ref = job.py3gpp[j] == kFillerMark ? 127 : gdr::sat6(job.py3gpp[j]);
          if (loads_[c][l] != ref) bad_py++;
        }
      }
    }
    stats.expect(bad == 0, tag + ": posteriors match the model (" + std::to_string(bad) +
                               " lanes differ)");
    if (job.has_py3gpp) {
      // nothing past the active columns may hold a soft value
      for (int j = cols * zc - 2 * zc; j < static_cast<int>(job.py3gpp.size()); j++)
        if (job.py3gpp[j] != 0 && job.py3gpp[j] != kFillerMark) bad_py++;
      stats.expect(bad_py == 0, tag + ": posteriors match py3gpp (" + std::to_string(bad_py) +
                                    " positions differ)");
    }
    loads_.clear();
    load_order_.pop_front();
    loaded_done_++;
    load_cycles_ += load_last_ - load_first_ + 1;
    load_llrs_ += static_cast<uint64_t>(cols) * zc;
    load_active_ = false;
  }

  void check_wb() {
    if (!stats.expect(!wb_order_.empty(), "write-back beat with no job")) return;
    const Job& job = jobs_[wb_order_.front()];
    const std::string tag = job.name + " #" + std::to_string(job.index);
    const bool empty_job = job.act == gdr::HarqAction::kNone || job.flushed;
    stats.expect(top_->wb_jid_o == job.jid, tag + ": write-back jid");
    if (empty_job) {
      stats.expect(top_->wb_empty_o && top_->wb_last_o, tag + ": one empty write-back beat");
      wb_order_.pop_front();
      wb_done_++;
      wb_beat_ = 0;
      return;
    }
    std::vector<int> pages;
    for (int p = 0; p < static_cast<int>(job.touched.size()); p++)
      if (job.touched[p]) pages.push_back(p);
    const int total = static_cast<int>(pages.size()) * kPageWords;
    const int page = pages[std::min(wb_beat_ / kPageWords, static_cast<int>(pages.size()) - 1)];
    const int word = wb_beat_ % kPageWords;
    stats.expect(!top_->wb_empty_o && top_->wb_page_o == static_cast<unsigned>(page) &&
                     top_->wb_word_o == static_cast<unsigned>(word),
                 tag + ": write-back page " + std::to_string(top_->wb_page_o) + " word " +
                     std::to_string(top_->wb_word_o) + " expected " + std::to_string(page) +
                     "/" + std::to_string(word));
    int bad = 0;
    for (int i = 0; i < kWordLlrs; i++) {
      int j = page * gdr::kHarqPageLlrs + word * kWordLlrs + i;
      int got = sext(get_bits(top_->wb_data_o, 6 * i, 6), 6);
      if (got != job.after.value[j]) bad++;
    }
    bad += get_bits(top_->wb_data_o, 252, 4) != 0;
    stats.expect(bad == 0, tag + ": write-back data page " + std::to_string(page) + " word " +
                               std::to_string(word));
    const bool last = wb_beat_ + 1 == total;
    stats.expect(top_->wb_last_o == last, tag + ": write-back last flag");
    wb_beat_++;
    if (wb_beat_ == total) {
      wb_order_.pop_front();
      wb_done_++;
      wb_beat_ = 0;
    }
  }

  std::vector<Job> jobs_;
  std::mt19937 rng_;
  int ready_percent_;
  int gap_percent_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_rate_recovery> top_;
  uint64_t cycle_ = 0;
  uint64_t beats_ = 0;
  uint64_t in_job_stalls_ = 0;
  bool load_active_ = false;
  uint64_t load_first_ = 0;
  uint64_t load_last_ = 0;
  uint64_t load_cycles_ = 0;
  uint64_t load_llrs_ = 0;
  bool requested_ = false;
  bool skip_reset_ = false;

  std::deque<int> dispatch_queue_;
  bool disp_offer_ = false;
  std::deque<int> pool_order_;
  int pool_job_ = -1;
  int pool_beat_ = 0;
  bool beat_offer_ = false;
  std::deque<int> pf_queue_;
  bool pf_header_sent_ = false;
  bool pf_offer_ = false;
  std::vector<int> pf_pages_;
  int pf_word_ = 0;
  std::deque<int> load_order_;
  std::vector<std::vector<int>> loads_;
  size_t loaded_done_ = 0;
  std::deque<int> wb_order_;
  int wb_beat_ = 0;
  size_t wb_done_ = 0;
};

std::vector<Job> directed_jobs(Generator& gen) {
  using gdr::HarqAction;
  std::vector<Job> jobs;
  const int qms[5] = {1, 2, 4, 6, 8};
  // repeats reach a position before its first write (second review case)
  for (int rv = 0; rv < 4; rv++)
    jobs.push_back(gen.make(2, 72, 0, 3600, rv, 2, 9000, HarqAction::kNone, "dr6"));
  // rv3 with e above ncb and fillers inside the window
  for (int qm : qms) {
    jobs.push_back(gen.make(2, 72, 204, 3600, 3, qm, 3600 / qm * qm * 2, HarqAction::kAppend,
                            "rv3_fill_bg2"));
    const int zbig = kLanes >= 384 ? 384 : 96;
    jobs.push_back(gen.make(1, zbig, 424, 66 * zbig, 3, qm, 30000 / qm * qm, HarqAction::kCombine,
                            "rv3_fill_bg1"));
  }
  // smallest and largest lifting size, both graphs, every rv
  for (int rv = 0; rv < 4; rv++) {
    for (int bg = 1; bg <= 2; bg++) {
      const int kb = bg == 1 ? 22 : 10;
      const int n2 = (bg == 1 ? 66 : 50) * 2;
      jobs.push_back(gen.make(bg, 2, 3, n2, rv, qms[rv], 40 / qms[rv] * qms[rv] + qms[rv],
                              HarqAction::kCombine, "zc2"));
      jobs.push_back(gen.make(bg, 2, 0, (kb + 2) * 2 + 5, rv, qms[rv + 1], 200 / qms[rv + 1] * qms[rv + 1],
                              HarqAction::kAppend, "zc2_lbrm"));
      if (kLanes >= 384) {
        const int n = (bg == 1 ? 66 : 50) * 384;
        jobs.push_back(gen.make(bg, 384, 100 * rv, rv % 2 ? n : (kb + 2) * 384 + 1000, rv,
                                qms[(rv + bg) % 5], 9000 / 8 * 8, HarqAction::kCombine, "zc384"));
      }
    }
  }
  // every qm at every rv on a mid-size limited buffer
  for (int rv = 0; rv < 4; rv++)
    for (int qm : qms)
      jobs.push_back(gen.make(1, 48, 40, 2900, rv, qm, 4000 / qm * qm, HarqAction::kCombine,
                              "qm_rv"));
  return jobs;
}

// phase a and phase b rates with a pool that never pauses and no backpressure
void measure(Generator& gen) {
  std::printf("%-5s %-4s %-3s %-3s %-7s %-14s %-14s\n", "bg", "zc", "qm", "rv", "e",
              "beats/cycle", "llrs/cycle B");
  for (int zc : {2, 16, 32, 36, 72, 144, 384}) {
    if (zc > kLanes) continue;
    for (int qm : {2, 6, 8}) {
      const int bg = zc == 384 ? 1 : 2;
      const int n = (bg == 1 ? 66 : 50) * zc;
      const int e = std::min(131064, n * 3 / 2) / qm * qm;
      std::vector<Job> jobs;
      for (int i = 0; i < 4; i++)
        jobs.push_back(gen.make(bg, zc, 0, n, i, qm, e, gdr::HarqAction::kNone, "measure"));
      Bench bench(jobs, 7, 100, 0);
      bench.run(2000000);
      const double rate_a = static_cast<double>(bench.beats()) /
                            static_cast<double>(bench.beats() + bench.in_job_stalls());
      const double rate_b = static_cast<double>(bench.load_llrs()) /
                            static_cast<double>(bench.load_cycles());
      std::printf("%-5d %-4d %-3d %-3s %-7d %-14.3f %-14.1f\n", bg, zc, qm, "0-3", e, rate_a,
                  rate_b);
      if (zc >= 32) {
        stats.expect(rate_a >= 0.95, "phase a keeps one beat per cycle at zc " +
                                         std::to_string(zc) + " qm " + std::to_string(qm));
        stats.expect(rate_b >= std::min(64.0, static_cast<double>(zc)) * 0.9,
                     "phase b rate at zc " + std::to_string(zc));
      }
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string cases;
  unsigned seed = 1;
  int random_jobs = 60;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--cases" && i + 1 < argc) cases = argv[++i];
    if (arg == "--seed" && i + 1 < argc) seed = static_cast<unsigned>(std::atoi(argv[++i]));
    if (arg == "--jobs" && i + 1 < argc) random_jobs = std::atoi(argv[++i]);
    if (arg == "--measure") {
      Generator gen(seed);
      measure(gen);
      std::printf("unit-rate_recovery measure: %llu checks, %llu mismatches\n",
                  static_cast<unsigned long long>(stats.checks),
                  static_cast<unsigned long long>(stats.mismatches));
      return stats.mismatches == 0 ? 0 : 1;
    }
  }

  Generator gen(seed);
  std::vector<Job> all = directed_jobs(gen);
  if (!cases.empty()) {
    std::vector<Job> py = load_py3gpp(cases, gen);
    stats.expect(!py.empty(), "py3gpp cases were read");
    all.insert(all.end(), py.begin(), py.end());
  } else {
    stats.expect(false, "no py3gpp case file given (--cases)");
  }
  for (int i = 0; i < random_jobs; i++) all.push_back(gen.random_job("random"));

  // directed and py3gpp jobs with light backpressure, then all of them with heavy stalls
  {
    Bench bench(all, seed, 90, 5);
    bench.run(20000000);
    std::printf("pass 1: %zu jobs in %llu cycles\n", all.size(),
                static_cast<unsigned long long>(bench.cycles()));
  }
  {
    std::vector<Job> part(all.begin(), all.begin() + std::min<size_t>(all.size(), 40));
    Bench bench(part, seed + 1, 30, 40);
    bench.run(20000000);
    std::printf("pass 2: %zu jobs in %llu cycles\n", part.size(),
                static_cast<unsigned long long>(bench.cycles()));
  }

  // reset in mid-traffic, then a dispatch in the first cycle after release
  {
    std::vector<Job> first(all.begin(), all.begin() + std::min<size_t>(all.size(), 12));
    std::vector<Job> second(all.end() - std::min<size_t>(all.size(), 12), all.end());
    for (uint64_t when : {700u, 2500u, 9000u}) {
      Bench bench(first, seed + 2, 70, 10);
      bench.interrupt(when, second);
      bench.run(20000000);
    }
    std::printf("pass 3: reset in mid-traffic at three points\n");
  }

  std::printf("unit-rate_recovery: %llu checks, %llu mismatches\n",
              static_cast<unsigned long long>(stats.checks),
              static_cast<unsigned long long>(stats.mismatches));
  return (stats.mismatches == 0 && stats.checks > 0) ? 0 : 1;
}
