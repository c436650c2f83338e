#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

#if TB_AXI
#include "Vgdr_harq_axi.h"
using Top = Vgdr_harq_axi;
#else
#include "Vgdr_harq_sram.h"
using Top = Vgdr_harq_sram;
#endif

#ifndef TB_PAGES
#error "TB_PAGES must match the verilated PAGE_COUNT"
#endif

namespace {

constexpr int kPages = TB_PAGES;
constexpr int kPageWords = 64;
constexpr uint64_t kBase = 0x40000000ull + 0x5a0;  // 32-byte aligned, not on a 4 KiB boundary
constexpr uint64_t kBaseAligned = 0x40000000ull + 0x400;  // every page is two 32-beat bursts
constexpr int kOutstanding = 16;

using Word = std::array<uint32_t, 8>;

uint64_t mask_of(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

template <typename T>
uint64_t get_bits(const T& value, int lsb, int width) {
  return (static_cast<uint64_t>(value) >> lsb) & mask_of(width);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, int lsb, int width) {
  uint64_t result = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((value[bit / 32] >> (bit % 32)) & 1u) result |= 1ull << i;
  }
  return result;
}

template <std::size_t N>
void set_bits(VlWide<N>& value, int lsb, int width, uint64_t bits) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t m = 1u << (bit % 32);
    if ((bits >> i) & 1ull) {
      value[bit / 32] |= m;
    } else {
      value[bit / 32] &= ~m;
    }
  }
}

template <std::size_t N>
Word get_word(const VlWide<N>& value, int lsb) {
  Word w{};
  for (int i = 0; i < 8; ++i) w[i] = static_cast<uint32_t>(get_bits(value, lsb + 32 * i, 32));
  return w;
}

template <std::size_t N>
void set_word(VlWide<N>& value, int lsb, const Word& w) {
  for (int i = 0; i < 8; ++i) set_bits(value, lsb + 32 * i, 32, w[i]);
}

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;
  void expect(bool ok, const char* what, uint64_t cycle, long a = 0, long b = 0) {
    ++checks;
    if (ok) return;
    if (mismatches < 20) std::printf("mismatch at cycle %llu: %s (%ld, %ld)\n", (unsigned long long)cycle, what, a, b);
    ++mismatches;
  }
};

struct Knobs {
  double p_rd = 0.3, p_wr = 0.3, p_rd_ready = 0.8;
  bool whole_pages = false;
  int latency = 40;
  double p_slave_ready = 0.7, p_slave_data = 0.8, p_error = 0.0;
  bool out_of_range = false;
};

struct ReadExpect {
  uint32_t addr;
  int words;
  int done = 0;
  std::vector<bool> error;
};

struct WriteRun {
  uint32_t addr;
  int words;
  int sent = 0;
  std::vector<Word> data;
};

#if TB_AXI
// AXI4 slave with a fixed-order response per channel, latency and backpressure
struct Burst {
  uint64_t addr;
  int len;
  int beat = 0;
  uint64_t due = 0;
  bool error = false;
};
#endif

class Bench {
 public:
  explicit Bench(Top* top, uint64_t seed) : top_(top), rng_(seed) {}
  Stats stats;

  void reset(int cycles) {
    top_->rst_ni = 0;
    drive_idle();
    for (int i = 0; i < cycles; ++i) {
      tick_clock();
#if TB_AXI
      stats.expect(!top_->axi_arvalid_o && !top_->axi_awvalid_o && !top_->axi_wvalid_o, "no master valid in reset",
                   cycle_);
#endif
      stats.expect(!top_->rd_req_ready_o && !top_->wr_ready_o, "no transfer accepted in reset", cycle_);
    }
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 1;
    // writes in flight may or may not have landed
    for (uint32_t page : busy_pages()) {
      for (int w = 0; w < kPageWords; ++w) mem_.erase(page * kPageWords + w);
    }
    reads_.clear();
    runs_.clear();
    acks_.clear();
    read_pages_.clear();
    write_pages_.clear();
    rd_presenting_ = false;
#if TB_AXI
    ar_.clear();
    aw_.clear();
    wq_.clear();
    b_.clear();
    ack_error_.clear();
    page_error_ = false;
    reads_out_ = 0;
    writes_out_ = 0;
#endif
  }

  void run(int cycles, const Knobs& knobs) {
    knobs_ = knobs;
    for (int i = 0; i < cycles; ++i) step();
  }

  void drain() {
    Knobs k = knobs_;
    k.p_rd = 0;
    k.p_wr = 0;
    knobs_ = k;
    int guard = 0;
    while ((!reads_.empty() || !runs_.empty() || !acks_.empty()) && guard++ < 100000) step();
    stats.expect(reads_.empty() && runs_.empty() && acks_.empty(), "back end drains", cycle_);
  }

  // reads only, consumer always ready: words per cycle
  double read_rate(int cycles, int latency, bool whole_pages = false) {
    Knobs k;
    k.p_rd = 1.0;
    k.p_wr = 0.0;
    k.p_rd_ready = 1.0;
    k.latency = latency;
    k.p_slave_ready = 1.0;
    k.p_slave_data = 1.0;
    k.whole_pages = whole_pages;
    knobs_ = k;
    for (int i = 0; i < 2000; ++i) step();
    uint64_t start = words_read_;
    window_ = Window{};
    measuring_ = true;
    for (int i = 0; i < cycles; ++i) step();
    measuring_ = false;
    double rate = double(words_read_ - start) / cycles;
    drain();
    return rate;
  }

  // read bursts issued in the last rate window and the slot cycles left unused
  struct Window {
    uint64_t bursts = 0, beats = 0, idle_slot_cycles = 0, cycles_full = 0, cycles = 0;
  };
  const Window& window() const { return window_; }

#if TB_AXI
  // the design copies the base a cycle late, so nothing is in flight while it changes
  void set_base(uint64_t base) {
    drain();
    base_ = base;
    Knobs k = knobs_;
    k.p_rd = 0;
    k.p_wr = 0;
    knobs_ = k;
    for (int i = 0; i < 4; ++i) step();
  }
#endif

  uint64_t cycle() const { return cycle_; }
  uint64_t words_read() const { return words_read_; }
  uint64_t words_written() const { return words_written_; }
  uint64_t errors_seen() const { return errors_seen_; }

 private:
  Top* top_;
  std::mt19937_64 rng_;
  Knobs knobs_;
  Window window_;
  bool measuring_ = false;
  uint64_t cycle_ = 0;
  std::map<uint32_t, Word> mem_;
  std::deque<ReadExpect> reads_;
  std::deque<WriteRun> runs_;
  std::deque<std::pair<uint32_t, bool>> acks_;  // page, error expected
  std::multiset<uint32_t> read_pages_, write_pages_;
  bool rd_presenting_ = false;
  uint32_t rd_addr_ = 0;
  int rd_words_ = 0;
  uint64_t words_read_ = 0, words_written_ = 0, errors_seen_ = 0;
#if TB_AXI
  std::deque<Burst> ar_, aw_, wq_, b_;
  int reads_out_ = 0, writes_out_ = 0;
  uint64_t base_ = kBase;
#endif

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  std::set<uint32_t> busy_pages() const {
    std::set<uint32_t> pages(write_pages_.begin(), write_pages_.end());
    return pages;
  }

  void tick_clock() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  void drive_idle() {
    top_->rd_req_valid_i = 0;
    top_->rd_data_ready_i = 0;
    top_->wr_valid_i = 0;
#if TB_AXI
    top_->harq_base_i = base_;
    top_->axi_awready_i = 0;
    top_->axi_wready_i = 0;
    top_->axi_bvalid_i = 0;
    top_->axi_arready_i = 0;
    top_->axi_rvalid_i = 0;
#endif
  }

  uint32_t words_total() const { return kPages * kPageWords; }

  void new_traffic() {
    // a read of a page whose contents are known and not being written
    if (!rd_presenting_ && chance(knobs_.p_rd)) {
      uint32_t page = pick(0, kPages - 1);
      bool known = mem_.count(page * kPageWords) != 0;
      if (knobs_.out_of_range && chance(0.05)) {
        page = kPages + pick(0, 3);
        known = true;
      }
      if (known && write_pages_.count(page) == 0 && read_pages_.count(page) == 0) {
        int first = (knobs_.whole_pages || chance(0.7)) ? 0 : pick(0, kPageWords - 1);
        rd_addr_ = page * kPageWords + first;
        rd_words_ = (knobs_.whole_pages || chance(0.8)) ? kPageWords - first : pick(1, kPageWords - first);
        rd_presenting_ = true;
      }
    }
    // a run of words to the end of a page that nobody reads or has asked to read
    if (runs_.size() < 4 && chance(knobs_.p_wr)) {
      uint32_t page = pick(0, kPages - 1);
      if (knobs_.out_of_range && chance(0.05)) page = kPages + pick(0, 3);
      bool presented = rd_presenting_ && page == rd_addr_ / kPageWords;
      if (read_pages_.count(page) == 0 && write_pages_.count(page) == 0 && !presented) {
        WriteRun run;
        int first = (chance(0.7) || mem_.count(page * kPageWords) == 0) ? 0 : pick(1, kPageWords - 1);
        run.addr = page * kPageWords + first;
        run.words = kPageWords - first;
        for (int w = 0; w < run.words; ++w) {
          Word d;
          for (auto& x : d) x = static_cast<uint32_t>(rng_());
          run.data.push_back(d);
        }
        runs_.push_back(run);
        write_pages_.insert(page);
      }
    }
  }

  void drive() {
    drive_idle();
    if (rd_presenting_) {
      top_->rd_req_valid_i = 1;
      top_->rd_req_i = (uint64_t(rd_addr_) << 7) | uint64_t(rd_words_);
    }
    top_->rd_data_ready_i = chance(knobs_.p_rd_ready);
    if (!runs_.empty()) {
      const WriteRun& r = runs_.front();
      top_->wr_valid_i = 1;
      for (int i = 0; i < 9; ++i) top_->wr_i[i] = 0;
      set_bits(top_->wr_i, 0, 1, r.sent == r.words - 1);
      set_word(top_->wr_i, 1, r.data[r.sent]);
      set_bits(top_->wr_i, 257, 19, r.addr + r.sent);
    }
#if TB_AXI
    top_->axi_arready_i = chance(knobs_.p_slave_ready);
    top_->axi_awready_i = chance(knobs_.p_slave_ready);
    top_->axi_wready_i = chance(knobs_.p_slave_ready);
    if (!ar_.empty() && ar_.front().due <= cycle_ && chance(knobs_.p_slave_data)) {
      const Burst& b = ar_.front();
      uint32_t word = static_cast<uint32_t>((b.addr - base_) / 32) + b.beat;
      top_->axi_rvalid_i = 1;
      top_->axi_rid_i = 0;
      top_->axi_rlast_i = b.beat == b.len;
      top_->axi_rresp_i = b.error ? (chance(0.5) ? 2 : 3) : 0;
      set_word(top_->axi_rdata_i, 0, mem_word(word));
    }
    if (!b_.empty() && b_.front().due <= cycle_ && chance(knobs_.p_slave_data)) {
      top_->axi_bvalid_i = 1;
      top_->axi_bid_i = 0;
      top_->axi_bresp_i = b_.front().error ? (chance(0.5) ? 2 : 3) : 0;
    }
#endif
  }

  Word mem_word(uint32_t word) const {
    auto it = mem_.find(word);
    return it == mem_.end() ? Word{} : it->second;
  }

  void observe() {
    // read request accepted
    if (top_->rd_req_valid_i && top_->rd_req_ready_o) {
      ReadExpect r{rd_addr_, rd_words_};
      r.error.assign(rd_words_, rd_addr_ >= words_total());
      reads_.push_back(r);
      read_pages_.insert(rd_addr_ / kPageWords);
      rd_presenting_ = false;
    }

#if TB_AXI
    observe_axi();
#endif

    // read data, in request order
    if (top_->rd_data_valid_o && top_->rd_data_ready_i) {
      stats.expect(!reads_.empty(), "read data expected", cycle_);
      if (!reads_.empty()) {
        ReadExpect& r = reads_.front();
        uint32_t word = r.addr + r.done;
        bool error = get_bits(top_->rd_data_o, 0, 1);
        bool last = get_bits(top_->rd_data_o, 1, 1);
        Word got = get_word(top_->rd_data_o, 2);
        stats.expect(error == r.error[r.done], "read error flag", cycle_, error, r.error[r.done]);
        if (!error) stats.expect(got == mem_word(word), "read data", cycle_, got[0], mem_word(word)[0]);
        stats.expect(last == (r.done + 1 == r.words), "read last", cycle_, last, r.done);
        errors_seen_ += error;
        ++words_read_;
        if (++r.done == r.words) {
          read_pages_.erase(read_pages_.find(r.addr / kPageWords));
          reads_.pop_front();
        }
      }
    }

    // write beats
    if (top_->wr_valid_i && top_->wr_ready_o) {
      WriteRun& r = runs_.front();
      uint32_t word = r.addr + r.sent;
      if (word < words_total()) mem_[word] = r.data[r.sent];
      ++words_written_;
      if (++r.sent == r.words) {
        acks_.push_back({r.addr / kPageWords, r.addr >= words_total()});
        runs_.pop_front();
      }
    }

    // one acknowledgement per page, in order
    if (top_->wr_ack_valid_o) {
      stats.expect(!acks_.empty(), "acknowledgement expected", cycle_);
      if (!acks_.empty()) {
        auto [page, error] = acks_.front();
        acks_.pop_front();
        write_pages_.erase(write_pages_.find(page));
#if TB_AXI
        error = error || ack_error_.front();
        ack_error_.pop_front();
#endif
        stats.expect(bool(top_->wr_ack_error_o) == error, "acknowledgement error", cycle_, top_->wr_ack_error_o, error);
        errors_seen_ += top_->wr_ack_error_o;
      }
    }
  }

#if TB_AXI
  std::deque<bool> ack_error_;
  bool page_error_ = false;

  void check_burst(uint64_t addr, int len, int size, int burst, const char* channel) {
    stats.expect(size == 5 && burst == 1, channel, cycle_, size, burst);
    stats.expect(len < 32, "burst at most 32 beats", cycle_, len);
    stats.expect((addr & 31) == 0, "burst aligned to the beat", cycle_, long(addr & 31));
    stats.expect((addr & 4095) + uint64_t(len + 1) * 32 <= 4096, "burst inside 4 KiB", cycle_, long(addr & 4095), len);
  }

  void observe_axi() {
    if (measuring_) {
      ++window_.cycles;
      window_.idle_slot_cycles += kOutstanding - reads_out_;
      window_.cycles_full += reads_out_ == kOutstanding;
      if (top_->axi_arvalid_o && top_->axi_arready_i) {
        ++window_.bursts;
        window_.beats += top_->axi_arlen_o + 1;
      }
    }

    if (top_->axi_arvalid_o && top_->axi_arready_i) {
      Burst b{top_->axi_araddr_o, top_->axi_arlen_o};
      check_burst(b.addr, b.len, top_->axi_arsize_o, top_->axi_arburst_o, "read burst type");
      b.due = cycle_ + pick(knobs_.latency / 2, knobs_.latency);
      b.due = std::max<uint64_t>(b.due, ar_.empty() ? 0 : ar_.back().due);
      b.error = chance(knobs_.p_error);
      if (b.error) {
        // every beat of the burst reports the error
        uint32_t first = static_cast<uint32_t>((b.addr - base_) / 32);
        for (auto& r : reads_) {
          for (int i = 0; i < r.words; ++i) {
            uint32_t w = r.addr + i;
            if (w >= first && w <= first + b.len && i >= r.done) r.error[i] = true;
          }
        }
      }
      ar_.push_back(b);
      ++reads_out_;
      stats.expect(reads_out_ <= kOutstanding, "at most 16 reads outstanding", cycle_, reads_out_);
    }
    if (top_->axi_rvalid_i && top_->axi_rready_o) {
      Burst& b = ar_.front();
      if (++b.beat > b.len) {
        ar_.pop_front();
        --reads_out_;
      }
    }
    if (top_->axi_awvalid_o && top_->axi_awready_i) {
      Burst b{top_->axi_awaddr_o, top_->axi_awlen_o};
      check_burst(b.addr, b.len, top_->axi_awsize_o, top_->axi_awburst_o, "write burst type");
      aw_.push_back(b);
      wq_.push_back(b);
      ++writes_out_;
      stats.expect(writes_out_ <= kOutstanding, "at most 16 writes outstanding", cycle_, writes_out_);
    }
    if (top_->axi_wvalid_o && top_->axi_wready_i) {
      stats.expect(!wq_.empty(), "write data after its address", cycle_);
      if (!wq_.empty()) {
        Burst& b = wq_.front();
        uint32_t word = static_cast<uint32_t>((b.addr - base_) / 32) + b.beat;
        Word data = get_word(top_->axi_wdata_o, 0);
        stats.expect(top_->axi_wstrb_o == 0xffffffffu, "full write strobes", cycle_);
        stats.expect(bool(top_->axi_wlast_o) == (b.beat == b.len), "write last", cycle_, b.beat, b.len);
        // the design wrote this word to the slave; compare with what the test sent
        bool found = false;
        for (const auto& r : runs_) {
          if (word >= r.addr && word < r.addr + r.sent) {
            found = r.data[word - r.addr] == data;
          }
        }
        if (!found) found = mem_word(word) == data;
        stats.expect(found, "write data at its address", cycle_, word);
        if (++b.beat > b.len) {
          Burst done = b;
          wq_.pop_front();
          done.due = std::max<uint64_t>(cycle_ + pick(knobs_.latency / 2, knobs_.latency),
                                        b_.empty() ? 0 : b_.back().due);
          done.error = chance(knobs_.p_error);
          b_.push_back(done);
        }
      }
    }
    if (top_->axi_bvalid_i && top_->axi_bready_o) {
      Burst b = b_.front();
      b_.pop_front();
      --writes_out_;
      page_error_ = page_error_ || b.error;
      uint32_t end_word = static_cast<uint32_t>((b.addr - base_) / 32) + b.len;
      if ((end_word % kPageWords) == kPageWords - 1) {
        ack_error_.push_back(page_error_);
        page_error_ = false;
      }
    }
  }
#endif

  void step() {
    new_traffic();
    drive();
    top_->clk_i = 0;
    top_->eval();
    observe();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }
};

#if TB_AXI
void report_window(const char* what, double rate, const Bench::Window& w) {
  std::printf("harq_axi %s: %.3f read words per cycle at 400 cycles of latency, %.1f beats per burst, "
              "%d bursts outstanding in %.1f%% of cycles, %.2f idle slot cycles per burst\n",
              what, rate, double(w.beats) / std::max<uint64_t>(w.bursts, 1), kOutstanding,
              100.0 * double(w.cycles_full) / std::max<uint64_t>(w.cycles, 1),
              double(w.idle_slot_cycles) / std::max<uint64_t>(w.bursts, 1));
}

// A slot stays empty for the cycle in which its count drops and the cycle in which the next
// address is registered. The window edges can cut one such gap, hence the slack of two.
void check_slots(Bench& bench, const char* what) {
  const Bench::Window& w = bench.window();
  bench.stats.expect(w.bursts > 0 && w.idle_slot_cycles <= 2 * w.bursts + 2, what, bench.cycle(),
                     long(w.idle_slot_cycles), long(w.bursts));
}
#endif

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto top = std::make_unique<Top>();
  unsigned long long seed = 0xbac0 + kPages;
  for (int i = 1; i < argc; ++i) std::sscanf(argv[i], "+seed=%llu", &seed);
  Bench bench(top.get(), seed);
  bench.reset(5);

  Knobs mixed;
  bench.run(40000, mixed);
  bench.drain();

  Knobs busy = mixed;
  busy.p_rd = 0.8;
  busy.p_wr = 0.8;
  busy.p_rd_ready = 0.5;
  bench.run(40000, busy);
  bench.drain();

#if TB_AXI
  Knobs slow = mixed;
  slow.latency = 400;
  slow.p_slave_ready = 0.5;
  slow.p_slave_data = 0.6;
  slow.p_rd = 0.9;
  slow.p_wr = 0.9;
  slow.p_error = 0.05;
  bench.run(60000, slow);
  bench.drain();
  // mixed reads at the unaligned base, whole pages there, then whole pages at an aligned base
  double rate = bench.read_rate(8000, 400);
  report_window("mixed reads", rate, bench.window());
  bench.stats.expect(rate > 0.9, "read rate at 400 cycles of latency", bench.cycle(), long(rate * 1000));
  check_slots(bench, "slots reused two cycles after their last beat, mixed reads");
  double page_rate = bench.read_rate(8000, 400, true);
  report_window("whole pages", page_rate, bench.window());
  bench.stats.expect(page_rate > 0.93, "whole-page read rate", bench.cycle(), long(page_rate * 1000));
  check_slots(bench, "slots reused two cycles after their last beat, whole pages");
  bench.set_base(kBaseAligned);
  double aligned_rate = bench.read_rate(8000, 400, true);
  report_window("whole pages, 1 KiB base", aligned_rate, bench.window());
  bench.stats.expect(aligned_rate > 0.99, "whole-page read rate at a 1 KiB base", bench.cycle(),
                     long(aligned_rate * 1000));
  bench.stats.expect(bench.window().beats == 32 * bench.window().bursts, "32-beat bursts at a 1 KiB base",
                     bench.cycle(), long(bench.window().beats), long(bench.window().bursts));
  check_slots(bench, "slots reused two cycles after their last beat, 1 KiB base");
  bench.set_base(kBase);
#else
  Knobs range = mixed;
  range.out_of_range = true;
  bench.run(20000, range);
  bench.drain();
  double rate = bench.read_rate(8000, 0);
  std::printf("harq_sram %d pages: %.3f read words per cycle\n", kPages, rate);
  bench.stats.expect(rate > 0.97, "one read word per cycle", bench.cycle(), long(rate * 1000));
#endif

  // reset with traffic in flight, then traffic from the first cycle after it
  bench.run(3000, busy);
  bench.reset(4);
  bench.run(20000, mixed);
  bench.drain();

  bench.stats.expect(bench.words_read() > 10000 && bench.words_written() > 10000, "traffic moved", bench.cycle());
#if TB_AXI
  bench.stats.expect(bench.errors_seen() > 10, "error responses seen", bench.cycle());
#else
  bench.stats.expect(bench.errors_seen() > 2, "out of range errors seen", bench.cycle());
#endif
  std::printf("unit-harq_backend %s: %llu checks, %llu mismatches\n", TB_AXI ? "axi" : "sram",
              (unsigned long long)bench.stats.checks, (unsigned long long)bench.stats.mismatches);
  top->final();
  gdr_write_coverage(top->contextp());
  return (bench.stats.mismatches == 0 && bench.stats.checks > 0) ? 0 : 1;
}
