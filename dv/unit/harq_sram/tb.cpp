#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "verilated.h"
#include "Vgdr_harq_sram.h"
#include "../../coverage/gdr_coverage.h"

#ifndef TB_PAGES
#error "TB_PAGES must match the verilated PAGE_COUNT"
#endif

namespace {

constexpr int kPages = TB_PAGES;
constexpr int kPageWords = 64;
constexpr uint32_t kWords = kPages * kPageWords;
// documented figures: first word after the request, acknowledgement after the last beat
constexpr int kReadLatency = 7;
constexpr int kAckLatency = 2;

using Word = std::array<uint32_t, 8>;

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

struct Beat {
  uint32_t addr;
  Word data;
  bool last;
};

struct Read {
  uint32_t addr;
  int words;
  uint64_t accepted = 0;
  int done = 0;
};

struct Written {
  uint64_t cycle;
  Word data;
};

// A word read by a request accepted in cycle a must hold the last write to it accepted in a
// cycle up to a. A write accepted after a may or may not be seen.
class Bench {
 public:
  explicit Bench(Vgdr_harq_sram* top, uint64_t seed) : top_(top), rng_(seed) {}

  uint64_t checks = 0, mismatches = 0;
  uint64_t strict_reads = 0, late_new = 0, late_old = 0;

  void expect(bool ok, const char* what, long a = 0, long b = 0) {
    ++checks;
    if (ok) return;
    if (mismatches < 20) std::printf("mismatch at cycle %llu: %s (%ld, %ld)\n", (unsigned long long)cycle_, what, a, b);
    ++mismatches;
  }

  void reset() {
    top_->rst_ni = 0;
    idle();
    for (int i = 0; i < 4; ++i) {
      tick();
      expect(!top_->rd_req_ready_o && !top_->wr_ready_o, "closed in reset");
    }
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 1;
    top_->eval();
    expect(!top_->rd_req_ready_o && !top_->wr_ready_o, "closed in the first cycle after reset");
  }

  Word random_word() {
    Word w;
    for (auto& x : w) x = static_cast<uint32_t>(rng_());
    return w;
  }

  // a run from addr to the end of its page
  void queue_run(uint32_t addr) {
    uint32_t end = (addr / kPageWords + 1) * kPageWords;
    for (uint32_t a = addr; a < end; ++a) beats_.push_back({a, random_word(), a + 1 == end});
    acks_.push_back({0, addr >= kWords});
  }

  void queue_read(uint32_t addr, int words) { reqs_.push_back({addr, words}); }

  bool busy() const { return !beats_.empty() || !reqs_.empty() || !reads_.empty() || !acks_.empty(); }

  void drain() {
    int guard = 0;
    while (busy() && guard++ < 20000) step();
    expect(!busy(), "storage drains");
    for (int i = 0; i < 4; ++i) step();
  }

  // one word written and acknowledged before the test reads it
  void fill(uint32_t addr) {
    queue_run(addr);
    drain();
  }

  void set_ready(double p) { p_ready_ = p; }
  void hold_reads(bool hold) { hold_reads_ = hold; }
  void hold_writes(bool hold) { hold_writes_ = hold; }
  uint64_t cycle() const { return cycle_; }
  int last_latency() const { return last_latency_; }

  void step() {
    idle();
    if (!reqs_.empty() && !hold_reads_) {
      top_->rd_req_valid_i = 1;
      top_->rd_req_i = (reqs_.front().addr << 7) | uint32_t(reqs_.front().words);
    }
    if (!beats_.empty() && !hold_writes_) {
      const Beat& b = beats_.front();
      top_->wr_valid_i = 1;
      for (int i = 0; i < 9; ++i) top_->wr_i[i] = 0;
      set_bits(top_->wr_i, 0, 1, b.last);
      for (int i = 0; i < 8; ++i) set_bits(top_->wr_i, 1 + 32 * i, 32, b.data[i]);
      set_bits(top_->wr_i, 257, 19, b.addr);
    }
    top_->rd_data_ready_i = std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p_ready_;
    top_->clk_i = 0;
    top_->eval();
    observe();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

 private:
  Vgdr_harq_sram* top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  double p_ready_ = 1.0;
  bool hold_reads_ = false, hold_writes_ = false;
  std::deque<Beat> beats_;
  std::deque<Read> reqs_, reads_;
  std::deque<std::pair<uint64_t, bool>> acks_;  // cycle of the last beat, error expected
  std::map<uint32_t, std::vector<Written>> history_;
  bool stalled_ = false;
  Word stalled_word_{};
  uint64_t stalled_flags_ = 0;
  int last_latency_ = -1;

  void idle() {
    top_->rd_req_valid_i = 0;
    top_->rd_data_ready_i = 0;
    top_->wr_valid_i = 0;
  }

  void tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  void check_word(const Read& r, const Word& got) {
    uint32_t addr = r.addr + r.done;
    auto it = history_.find(addr);
    expect(it != history_.end(), "read of a word never written", addr);
    if (it == history_.end()) return;
    const std::vector<Written>& writes = it->second;
    int settled = -1;
    for (int i = 0; i < int(writes.size()); ++i) {
      if (writes[i].cycle <= r.accepted) settled = i;
    }
    expect(settled >= 0, "read of a word written only after the request", addr);
    if (settled < 0) return;
    int later = settled;
    while (later + 1 < int(writes.size()) && writes[later + 1].cycle < cycle_) ++later;
    if (later == settled) {
      ++strict_reads;
      expect(got == writes[settled].data, "read data", addr, long(got[0]));
      return;
    }
    bool ok = got == writes[settled].data;
    if (ok) {
      ++late_old;
    } else {
      for (int i = settled + 1; i <= later; ++i) ok = ok || got == writes[i].data;
      late_new += ok;
    }
    expect(ok, "read data with a later write", addr, long(got[0]));
  }

  void observe() {
    // data stays put while the consumer stalls
    if (stalled_) {
      expect(top_->rd_data_valid_o, "valid held while stalled");
      expect(get_word(top_->rd_data_o, 2) == stalled_word_ && get_bits(top_->rd_data_o, 0, 2) == stalled_flags_,
             "data held while stalled");
    }
    stalled_ = top_->rd_data_valid_o && !top_->rd_data_ready_i;
    if (stalled_) {
      stalled_word_ = get_word(top_->rd_data_o, 2);
      stalled_flags_ = get_bits(top_->rd_data_o, 0, 2);
    }

    if (top_->rd_data_valid_o && top_->rd_data_ready_i) {
      expect(!reads_.empty(), "read data expected");
      if (!reads_.empty()) {
        Read& r = reads_.front();
        uint32_t addr = r.addr + r.done;
        bool error = get_bits(top_->rd_data_o, 0, 1);
        bool last = get_bits(top_->rd_data_o, 1, 1);
        Word got = get_word(top_->rd_data_o, 2);
        if (r.done == 0) last_latency_ = int(cycle_ - r.accepted);
        expect(error == (addr >= kWords), "read error flag", addr, error);
        expect(last == (r.done + 1 == r.words), "read last", r.done, last);
        if (addr >= kWords) {
          expect(got == Word{}, "out-of-range word reads as zero", addr);
        } else {
          check_word(r, got);
        }
        if (++r.done == r.words) reads_.pop_front();
      }
    }

    if (top_->rd_req_valid_i && top_->rd_req_ready_o) {
      Read r = reqs_.front();
      r.accepted = cycle_;
      reqs_.pop_front();
      reads_.push_back(r);
    }

    if (top_->wr_valid_i && top_->wr_ready_o) {
      Beat b = beats_.front();
      beats_.pop_front();
      if (b.addr < kWords) history_[b.addr].push_back({cycle_, b.data});
      if (b.last) {
        for (auto& a : acks_) {
          if (a.first == 0) {
            a.first = cycle_;
            break;
          }
        }
      }
    }

    if (top_->wr_ack_valid_o) {
      expect(!acks_.empty() && acks_.front().first != 0, "acknowledgement expected");
      if (!acks_.empty()) {
        expect(cycle_ - acks_.front().first <= kAckLatency, "acknowledgement latency", long(cycle_ - acks_.front().first));
        expect(bool(top_->wr_ack_error_o) == acks_.front().second, "acknowledgement error", top_->wr_ack_error_o);
        acks_.pop_front();
      }
    } else if (!acks_.empty() && acks_.front().first != 0) {
      expect(cycle_ - acks_.front().first < kAckLatency, "acknowledgement late", long(cycle_ - acks_.front().first));
    }
  }
};

// a read of one word presented distance cycles after a run that starts with a write to it
void read_after_write(Bench& bench, uint32_t addr, int distance) {
  int write_at = distance < 0 ? -distance : 0;
  int read_at = distance > 0 ? distance : 0;
  bench.queue_run(addr);
  bench.queue_read(addr, 1);
  for (int i = 0; i <= std::max(write_at, read_at); ++i) {
    bench.hold_writes(i < write_at);
    bench.hold_reads(i < read_at);
    bench.step();
  }
  bench.drain();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto top = std::make_unique<Vgdr_harq_sram>();
  Bench bench(top.get(), 0x5a3 + kPages);
  bench.reset();

  // read latency from an idle storage
  bench.fill(63);
  bench.queue_read(63, 1);
  bench.drain();
  std::printf("harq_sram %d pages: first read word %d cycles after its request\n", kPages, bench.last_latency());
  bench.expect(bench.last_latency() > 0 && bench.last_latency() <= kReadLatency, "read latency", bench.last_latency());

  // read after write at each distance, the word the first beat of a run, on every bank
  for (int bank = 0; bank < 16; ++bank) {
    uint32_t addr = 5 * kPageWords + 48 + bank;
    bench.fill(addr);
    for (int distance = -4; distance <= 8; ++distance) read_after_write(bench, addr, distance);
  }
  std::printf("harq_sram: %llu reads with one allowed word, %llu saw an older and %llu a later write\n",
              (unsigned long long)bench.strict_reads, (unsigned long long)bench.late_old,
              (unsigned long long)bench.late_new);

  // a page read beside a run on another page in the same bank order, so reads slip on writes
  bench.fill(2 * kPageWords);
  bench.fill(3 * kPageWords);
  for (int offset = 0; offset < 4; ++offset) {
    bench.hold_reads(true);
    bench.hold_writes(true);
    bench.queue_read(2 * kPageWords, 64);
    bench.queue_run(3 * kPageWords + offset);
    bench.hold_reads(false);
    bench.step();
    bench.hold_writes(false);
    bench.drain();
    // and a read of the page being written, one cycle behind the run
    bench.hold_reads(true);
    bench.hold_writes(true);
    bench.queue_run(3 * kPageWords);
    bench.queue_read(3 * kPageWords, 64);
    bench.hold_writes(false);
    bench.step();
    bench.hold_reads(false);
    bench.drain();
  }

  // back-pressure: the consumer stops while long reads run, then takes a word now and then
  for (int page = 8; page < 12; ++page) bench.fill(page * kPageWords);
  bench.set_ready(0.0);
  for (int page = 8; page < 12; ++page) bench.queue_read(page * kPageWords, 64);
  for (int i = 0; i < 300; ++i) bench.step();
  bench.set_ready(0.15);
  bench.drain();
  bench.set_ready(1.0);

  // out of range: a read across the end of the pool, and a run beyond it that must not alias
  bench.fill(kWords - 64);
  bench.fill(0);
  bench.queue_read(kWords - 3, 7);
  bench.drain();
  bench.queue_run(kWords);
  bench.queue_run(kWords + 64 * 3 + 17);
  bench.drain();
  bench.queue_read(0, 64);
  bench.queue_read(3 * kPageWords, 64);
  bench.queue_read(kWords + 5, 3);
  bench.drain();

  // mixed traffic on four pages, with reads of words still being written
  for (int page = 16; page < 20; ++page) bench.fill(page * kPageWords);
  std::mt19937_64 pick(kPages);
  for (int round = 0; round < 4000; ++round) {
    bench.set_ready(round % 1000 < 500 ? 0.9 : 0.4);
    uint32_t page = 16 + pick() % 4;
    if (pick() % 3 == 0) bench.queue_run(page * kPageWords + uint32_t(pick() % kPageWords));
    uint32_t first = page * kPageWords + uint32_t(pick() % kPageWords);
    bench.queue_read(first, 1 + int(pick() % std::min<uint32_t>(16, kPageWords * (page + 1) - first)));
    for (int i = 0; i < 16; ++i) bench.step();
  }
  bench.drain();

  bench.expect(bench.strict_reads > 1000 && bench.late_old + bench.late_new > 100, "reads of words still written");
  std::printf("harq_sram: %llu reads with one allowed word, %llu saw an older and %llu a later write\n",
              (unsigned long long)bench.strict_reads, (unsigned long long)bench.late_old,
              (unsigned long long)bench.late_new);
  std::printf("unit-harq_sram %d pages: %llu checks, %llu mismatches\n", kPages, (unsigned long long)bench.checks,
              (unsigned long long)bench.mismatches);
  top->final();
  gdr_write_coverage(top->contextp());
  return (bench.mismatches == 0 && bench.checks > 0) ? 0 : 1;
}
