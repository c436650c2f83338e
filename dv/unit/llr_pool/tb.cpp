#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgdr_pool_tb.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

#ifndef TB_INLINE
#error "TB_INLINE must match the verilated INLINE parameter"
#endif

namespace {

constexpr int kQueues = 16;
constexpr int kSlots = 32;
constexpr int kJobs = kQueues * kSlots;
constexpr int kPageBeats = 64;
constexpr int kBeatLlrs = 32;
constexpr int kPages = 512;
constexpr int kShareBits = 10;

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;

  void expect(bool ok, uint64_t cycle, const char* what, long a = 0, long b = 0) {
    ++checks;
    if (ok) return;
    if (mismatches < 20) std::printf("mismatch at cycle %llu: %s (%ld, %ld)\n", (unsigned long long)cycle, what, a, b);
    ++mismatches;
  }
};

int saturate(int value) { return std::max(-31, std::min(31, value)); }

int pages_for(int beats) { return (beats + kPageBeats - 1) / kPageBeats; }

struct Beat {
  int jid = 0;
  int gen = 0;
  std::vector<int> llrs;  // 8-bit input values
  uint32_t keep = 0;
  bool last = false;
  bool error = false;
  bool expect_ingress_drop = false;
  bool expect_pool_drop = false;
};

struct Job {
  int jid = 0;
  int gen = 0;
  std::vector<int> llrs;
  // LLRs of each beat as sent; whole beats when empty
  std::vector<int> sizes;
  int beats_sent = 0;
  int llrs_sent = 0;
  bool freed = false;
  bool error = false;
  int beats() const { return sizes.empty() ? int((llrs.size() + kBeatLlrs - 1) / kBeatLlrs) : int(sizes.size()); }
};

struct Expected {
  long count = 0;
  bool error = false;
};

class Bench {
 public:
  explicit Bench(uint32_t seed, VerilatedContext* context)
      : rng_(seed), context_(context), dut_(new Vgdr_pool_tb{context}) {
    for (int q = 0; q < kQueues; ++q) share_[q] = 32;
  }

  ~Bench() { dut_->final(); gdr_write_coverage(dut_->contextp()); }

  Stats stats;

  void reset(int cycles) {
    dut_->rst_ni = 0;
    idle_inputs();
    for (int i = 0; i < cycles; ++i) step();
    dut_->rst_ni = 1;
    pending_done_.clear();
    done_.clear();
    reads_.clear();
  }

  // drives extra inputs in every cycle while set
  std::function<void()> each_cycle;

  // one clock: inputs for this cycle are set, outputs of this cycle are observed
  void step() {
    if (each_cycle) each_cycle();
    apply_share();
    dut_->clk_i = 0;
    dut_->eval();
    rd_req_taken_ = dut_->rd_req_valid_i && dut_->rd_req_ready_o;
    fetch_taken_ = dut_->fetch_valid_i && dut_->fetch_ready_o;
    input_ready_ = TB_INLINE ? dut_->tready_o : dut_->wr_ready_o;
    observe();
    context_->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
    clear_pulses();
  }

  uint64_t cycle() const { return cycle_; }
  std::mt19937& rng() { return rng_; }

  void set_share(int queue, int pages) { share_[queue] = pages; }

  void post(int jid, bool posted, int gen) {
    dut_->post_we_i = 1;
    dut_->post_jid_i = jid;
    dut_->post_posted_i = posted;
    dut_->post_gen_i = gen;
    posted_gen_[jid] = gen;
    step();
  }

  Job make_job(int jid, int gen, int llr_count) {
    Job job;
    job.jid = jid;
    job.gen = gen;
    std::uniform_int_distribution<int> value(-128, 127);
    for (int i = 0; i < llr_count; ++i) job.llrs.push_back(value(rng_));
    return job;
  }

  Beat next_beat(Job& job) {
    Beat beat;
    beat.jid = job.jid;
    beat.gen = job.gen;
    int first = job.llrs_sent;
    int count = job.sizes.empty() ? std::min<int>(kBeatLlrs, int(job.llrs.size()) - first) : job.sizes[job.beats_sent];
    job.llrs_sent += count;
    beat.llrs.assign(job.llrs.begin() + first, job.llrs.begin() + first + count);
    beat.keep = count == 32 ? 0xffffffffu : ((1u << count) - 1u);
    ++job.beats_sent;
    beat.last = job.beats_sent == job.beats();
    beat.error = job.error;
    return beat;
  }

  // present one beat; the stream and the write port never stall outside reset
  void send(const Beat& beat) {
    drive(beat);
    if (beat.expect_ingress_drop) ++expect_ingress_drops_;
    if (beat.expect_pool_drop) {
      ++expect_pool_drops_;
      ++expect_queue_drops_[beat.jid >> 5];
    }
    step();
    stats.expect(input_ready_, cycle_, "input not ready outside reset");
  }

  // beat inputs of this cycle only
  void drive(const Beat& beat) {
    if (TB_INLINE) {
      dut_->tvalid_i = 1;
      for (int w = 0; w < 8; ++w) dut_->tdata_i[w] = 0;
      for (size_t i = 0; i < beat.llrs.size(); ++i) {
        dut_->tdata_i[i / 4] |= uint32_t(beat.llrs[i] & 0xff) << (8 * (i % 4));
      }
      dut_->tkeep_i = beat.keep;
      int queue = beat.jid >> 5;
      int slot = beat.jid & 31;
      dut_->tuser_i = queue | (slot << 4) | ((beat.gen & 0xff) << 9);
      dut_->tlast_i = beat.last;
    } else {
      dut_->wr_valid_i = 1;
      dut_->wr_jid_i = beat.jid;
      for (int w = 0; w < 6; ++w) dut_->wr_data_i[w] = 0;
      for (size_t i = 0; i < beat.llrs.size(); ++i) set_lane(i, saturate(beat.llrs[i]));
      dut_->wr_count_i = int(beat.llrs.size());
      dut_->wr_last_i = beat.last;
      dut_->wr_error_i = beat.error;
    }
  }

  uint64_t pool_drops() const { return pool_drops_; }

  // drops whose number the test could only count
  void add_pool_drops(uint64_t count, int queue) {
    expect_pool_drops_ += count;
    expect_queue_drops_[queue] += count;
  }

  void expect_done(const Job& job, bool error, long count) {
    pending_done_[job.jid] = Expected{count, error};
    expected_data_[job.jid] = job.llrs;
  }

  void expect_done(const Job& job) { expect_done(job, false, long(job.llrs.size())); }

  void free_job(int jid) { free_job(jid, posted_gen_[jid]); }

  void free_job(int jid, int gen) {
    dut_->free_valid_i = 1;
    dut_->free_jid_i = jid;
    dut_->free_gen_i = gen;
    step();
    done_.erase(jid);
  }

  void flush(int queue) {
    dut_->flush_free_i = 1u << queue;
    step();
    for (int slot = 0; slot < kSlots; ++slot) done_.erase(queue * kSlots + slot);
  }

  bool has_done(int jid) const { return done_.count(jid) != 0; }

  // read a finished chain with random backpressure and compare it with the sent values
  void read_job(int jid, int expect_beats = -1) {
    stats.expect(done_.count(jid) != 0, cycle_, "read of a job whose done was not seen", jid);
    const std::vector<int>& data = expected_data_[jid];
    int beats = expect_beats >= 0 ? expect_beats : int((data.size() + kBeatLlrs - 1) / kBeatLlrs);
    dut_->rd_req_valid_i = 1;
    dut_->rd_req_jid_i = jid;
    int guard = 0;
    do {
      step();
    } while (!rd_req_taken_ && guard++ < 1000);
    stats.expect(rd_req_taken_, cycle_, "read request never accepted", jid);
    dut_->rd_req_valid_i = 0;
    reads_.clear();
    std::uniform_int_distribution<int> percent(0, 99);
    guard = 0;
    while (int(reads_.size()) < beats && guard++ < 20000) {
      dut_->rd_ready_i = percent(rng_) < 70;
      step();
    }
    dut_->rd_ready_i = 0;
    stats.expect(int(reads_.size()) == beats, cycle_, "beats read", long(reads_.size()), beats);
    for (int b = 0; b < int(reads_.size()) && b < beats; ++b) {
      for (int lane = 0; lane < kBeatLlrs; ++lane) {
        size_t index = size_t(b) * kBeatLlrs + lane;
        int want = index < data.size() ? saturate(data[index]) : 0;
        int got = reads_[b].lanes[lane];
        stats.expect(got == want, cycle_, "llr value", got, want);
      }
      stats.expect(reads_[b].last == (b == beats - 1), cycle_, "rd_last position", b, beats);
    }
    done_.erase(jid);
  }

  void drain(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  void check_quiet(const char* where) {
    drain(40);
    stats.expect(pending_done_.empty(), cycle_, where, long(pending_done_.size()));
    stats.expect(ingress_drops_ == expect_ingress_drops_, cycle_, "ingress drops", long(ingress_drops_),
                 long(expect_ingress_drops_));
    stats.expect(pool_drops_ == expect_pool_drops_, cycle_, "pool drops", long(pool_drops_), long(expect_pool_drops_));
    for (int q = 0; q < 16; ++q) {
      stats.expect(queue_drops_[q] == expect_queue_drops_[q], cycle_, "pool drops of a queue",
                   long(queue_drops_[q]), long(expect_queue_drops_[q]));
    }
    for (auto& entry : pending_done_) std::printf("  missing done for jid %d\n", entry.first);
    pending_done_.clear();
  }

  int free_pages() const { return dut_->free_pages_o; }

  // look-aside prefetch port
  bool fetch(int jid, int beats, int max_cycles) {
    dut_->fetch_valid_i = 1;
    dut_->fetch_jid_i = jid;
    dut_->fetch_beats_i = beats;
    for (int i = 0; i < max_cycles; ++i) {
      step();
      if (fetch_taken_) {
        dut_->fetch_valid_i = 0;
        return true;
      }
    }
    dut_->fetch_valid_i = 0;
    return false;
  }

  // a request presented with the first beat of its job, in the first cycle it can be taken
  bool fetch_with_beat(int jid, int beats, const Beat& beat, int max_cycles) {
    dut_->fetch_valid_i = 1;
    dut_->fetch_jid_i = jid;
    dut_->fetch_beats_i = beats;
    for (int i = 0; i < max_cycles; ++i) {
      apply_share();
      dut_->eval();
      if (dut_->fetch_ready_o) {
        send(beat);
        dut_->fetch_valid_i = 0;
        return fetch_taken_;
      }
      step();
      if (fetch_taken_) break;
    }
    dut_->fetch_valid_i = 0;
    return false;
  }

  void set_llr_fetch_ready(bool ready) { dut_->llr_fetch_ready_i = ready; }

  std::deque<std::pair<int, int>> forwarded;
  std::deque<bool> forwarded_sparse;

 private:
  struct ReadBeat {
    std::vector<int> lanes;
    bool last = false;
  };

  void set_lane(size_t lane, int value) {
    uint64_t bits = uint64_t(value & 0x3f);
    size_t bit = lane * 6;
    dut_->wr_data_i[bit / 32] |= uint32_t(bits << (bit % 32));
    if (bit % 32 > 26) dut_->wr_data_i[bit / 32 + 1] |= uint32_t(bits >> (32 - bit % 32));
  }

  int get_lane(size_t lane) const {
    size_t bit = lane * 6;
    uint64_t word = dut_->rd_data_o[bit / 32];
    if (bit / 32 + 1 < 6) word |= uint64_t(dut_->rd_data_o[bit / 32 + 1]) << 32;
    int value = int((word >> (bit % 32)) & 0x3f);
    return value >= 32 ? value - 64 : value;
  }

  void apply_share() {
    for (int w = 0; w < 5; ++w) dut_->share_i[w] = 0;
    for (int q = 0; q < kQueues; ++q) {
      uint64_t value = uint64_t(share_[q]);
      int bit = q * kShareBits;
      dut_->share_i[bit / 32] |= uint32_t(value << (bit % 32));
      if (bit % 32 > 32 - kShareBits) dut_->share_i[bit / 32 + 1] |= uint32_t(value >> (32 - bit % 32));
    }
  }

  void idle_inputs() {
    clear_pulses();
    dut_->rd_req_valid_i = 0;
    dut_->rd_ready_i = 0;
    dut_->fetch_valid_i = 0;
    dut_->llr_fetch_ready_i = 1;
  }

  void clear_pulses() {
    dut_->post_we_i = 0;
    dut_->tvalid_i = 0;
    dut_->tkeep_i = 0;
    dut_->tlast_i = 0;
    dut_->wr_valid_i = 0;
    dut_->wr_last_i = 0;
    dut_->wr_error_i = 0;
    dut_->free_valid_i = 0;
    dut_->flush_free_i = 0;
  }

  void observe() {
    if (!dut_->rst_ni) return;
    if (dut_->done_valid_o) {
      int jid = dut_->done_jid_o;
      auto found = pending_done_.find(jid);
      stats.expect(found != pending_done_.end(), cycle_, "unexpected done", jid);
      if (found != pending_done_.end()) {
        stats.expect(long(dut_->done_count_o) == found->second.count, cycle_, "done count", long(dut_->done_count_o),
                     found->second.count);
        stats.expect(bool(dut_->done_error_o) == found->second.error, cycle_, "done error", dut_->done_error_o,
                     found->second.error);
        pending_done_.erase(found);
        done_[jid] = true;
      }
    }
    if (dut_->ingress_drop_o) ++ingress_drops_;
    if (dut_->pool_drop_o) {
      ++pool_drops_;
      ++queue_drops_[dut_->pool_drop_queue_o & 15];
    }
    if (dut_->rd_valid_o && dut_->rd_ready_i) {
      ReadBeat beat;
      for (int lane = 0; lane < kBeatLlrs; ++lane) beat.lanes.push_back(get_lane(lane));
      beat.last = dut_->rd_last_o;
      reads_.push_back(beat);
    }
    if (dut_->llr_fetch_valid_o && dut_->llr_fetch_ready_i) {
      forwarded.push_back({int(dut_->llr_fetch_jid_o), int(dut_->llr_fetch_beats_o)});
      forwarded_sparse.push_back(bool(dut_->llr_fetch_sparse_o));
    }
  }

  std::mt19937 rng_;

  std::map<int, int> posted_gen_;
  VerilatedContext* context_;
  std::unique_ptr<Vgdr_pool_tb> dut_;
  uint64_t cycle_ = 0;
  int share_[kQueues];
  std::map<int, Expected> pending_done_;
  std::map<int, bool> done_;
  std::map<int, std::vector<int>> expected_data_;
  std::vector<ReadBeat> reads_;
  bool rd_req_taken_ = false;
  bool fetch_taken_ = false;
  bool input_ready_ = false;
  uint64_t ingress_drops_ = 0;
  uint64_t pool_drops_ = 0;
  uint64_t expect_ingress_drops_ = 0;
  uint64_t expect_pool_drops_ = 0;
  uint64_t queue_drops_[16] = {};
  uint64_t expect_queue_drops_[16] = {};
};

int jid_of(int queue, int slot) { return queue * kSlots + slot; }

void send_job(Bench& bench, Job& job) {
  while (job.beats_sent < job.beats()) bench.send(bench.next_beat(job));
}

// one job in, read back
void test_basic(Bench& bench) {
  int jid = jid_of(3, 7);
  bench.post(jid, true, 5);
  Job job = bench.make_job(jid, 5, 1000);
  bench.expect_done(job);
  send_job(bench, job);
  bench.drain(10);
  bench.read_job(jid);
  bench.post(jid, false, 5);
  bench.check_quiet("basic");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after basic", bench.free_pages(), kPages);
}

// a queue that overruns its share loses its own job only, and the pages come back
void test_overrun(Bench& bench) {
  int small = jid_of(2, 0);
  int other = jid_of(9, 4);
  bench.set_share(2, 4);
  bench.post(small, true, 1);
  bench.post(other, true, 2);
  Job big = bench.make_job(small, 1, 6 * kPageBeats * kBeatLlrs);
  Job fine = bench.make_job(other, 2, 5 * kPageBeats * kBeatLlrs - 17);
  bench.expect_done(big, true, 4L * kPageBeats * kBeatLlrs);
  bench.expect_done(fine);
  while (big.beats_sent < big.beats() || fine.beats_sent < fine.beats()) {
    if (big.beats_sent < big.beats()) {
      Beat beat = bench.next_beat(big);
      beat.expect_pool_drop = big.beats_sent > 4 * kPageBeats;
      bench.send(beat);
    }
    if (fine.beats_sent < fine.beats()) bench.send(bench.next_beat(fine));
  }
  bench.drain(10);
  bench.read_job(other);
  bench.free_job(small);
  bench.post(small, false, 1);
  bench.post(other, false, 2);

  // the queue's pages are back: a job of exactly the share fits
  int again = jid_of(2, 1);
  bench.post(again, true, 3);
  Job fits = bench.make_job(again, 3, 4 * kPageBeats * kBeatLlrs);
  bench.expect_done(fits);
  send_job(bench, fits);
  bench.drain(10);
  bench.read_job(again);
  bench.post(again, false, 3);
  bench.set_share(2, 32);
  bench.check_quiet("overrun");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after overrun", bench.free_pages(), kPages);
}

// late beats of a released job are dropped; a new generation starts a new chain
void test_generations(Bench& bench) {
  int jid = jid_of(5, 9);
  bench.post(jid, true, 10);
  Job first = bench.make_job(jid, 10, 20 * kBeatLlrs);
  for (int i = 0; i < 8; ++i) bench.send(bench.next_beat(first));
  bench.drain(5);
  bench.free_job(jid);
  while (first.beats_sent < first.beats()) {
    Beat beat = bench.next_beat(first);
    beat.expect_pool_drop = true;
    bench.send(beat);
  }
  bench.post(jid, true, 11);
  Job second = bench.make_job(jid, 11, 3 * kBeatLlrs + 5);
  bench.expect_done(second);
  send_job(bench, second);
  bench.drain(10);
  bench.read_job(jid);
  bench.post(jid, false, 11);

  // released before any beat: the whole late stream is dropped
  int zombie = jid_of(6, 2);
  bench.post(zombie, true, 40);
  bench.free_job(zombie);
  Job late = bench.make_job(zombie, 40, 5 * kBeatLlrs);
  while (late.beats_sent < late.beats()) {
    Beat beat = bench.next_beat(late);
    beat.expect_pool_drop = true;
    bench.send(beat);
  }
  bench.post(zombie, true, 41);
  Job next = bench.make_job(zombie, 41, 2 * kBeatLlrs);
  bench.expect_done(next);
  send_job(bench, next);
  bench.drain(10);
  bench.read_job(zombie);
  bench.post(zombie, false, 41);

  // released before any beat and never streamed: the next generation is taken at once
  int quiet = jid_of(6, 3);
  bench.post(quiet, true, 50);
  bench.free_job(quiet);
  bench.post(quiet, true, 51);
  Job fresh = bench.make_job(quiet, 51, 2 * kBeatLlrs);
  bench.expect_done(fresh);
  send_job(bench, fresh);
  bench.drain(10);
  bench.read_job(quiet);
  bench.post(quiet, false, 51);

  // a stream abandoned without release is replaced by the next generation
  int abandoned = jid_of(7, 30);
  bench.post(abandoned, true, 200);
  Job cut = bench.make_job(abandoned, 200, 150 * kBeatLlrs);
  for (int i = 0; i < 100; ++i) bench.send(bench.next_beat(cut));
  bench.post(abandoned, true, 201);
  Job replacement = bench.make_job(abandoned, 201, 70 * kBeatLlrs);
  bench.expect_done(replacement);
  send_job(bench, replacement);
  bench.drain(10);
  bench.read_job(abandoned);
  bench.post(abandoned, false, 201);
  bench.check_quiet("generations");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after generations", bench.free_pages(),
                     kPages);
}

// beats the ingress must drop: unposted slot, wrong generation, empty or broken tkeep
void test_bad_beats(Bench& bench) {
  int jid = jid_of(11, 3);
  Job job = bench.make_job(jid, 7, 64);
  Beat unposted = bench.next_beat(job);
  unposted.expect_ingress_drop = true;
  bench.send(unposted);
  bench.post(jid, true, 8);
  job.beats_sent = 0;
  job.llrs_sent = 0;
  Beat wrong_gen = bench.next_beat(job);
  wrong_gen.expect_ingress_drop = true;
  bench.send(wrong_gen);
  job.gen = 8;
  job.beats_sent = 0;
  job.llrs_sent = 0;
  Beat empty = bench.next_beat(job);
  empty.keep = 0;
  empty.expect_ingress_drop = true;
  bench.send(empty);
  job.beats_sent = 0;
  job.llrs_sent = 0;
  Beat holes = bench.next_beat(job);
  holes.keep = 0xfffffffdu;
  holes.expect_ingress_drop = true;
  bench.send(holes);
  job.beats_sent = 0;
  job.llrs_sent = 0;
  bench.expect_done(job);
  send_job(bench, job);
  bench.drain(10);
  bench.read_job(jid);
  bench.post(jid, false, 8);
  bench.check_quiet("bad beats");
}

// A beat of a new generation in every cycle of a read: the beats taken before the read
// ends are dropped, and the one taken in the cycle it ends finds the chain released and
// starts the new chain.
void test_read_end(Bench& bench) {
  const int queue = 7;
  int jid = jid_of(queue, 4);
  bench.post(jid, true, 20);
  Job first = bench.make_job(jid, 20, 6 * kBeatLlrs);
  bench.expect_done(first);
  send_job(bench, first);
  bench.drain(10);
  bench.post(jid, true, 21);
  Job second = bench.make_job(jid, 21, 120 * kBeatLlrs);
  uint64_t drops_before = bench.pool_drops();
  bench.each_cycle = [&] { bench.drive(bench.next_beat(second)); };
  bench.read_job(jid);
  bench.drain(6);
  bench.each_cycle = nullptr;
  bench.drain(6);
  long dropped = long(bench.pool_drops() - drops_before);
  bench.stats.expect(dropped > 6 && dropped < second.beats_sent, bench.cycle(),
                     "beats dropped while the chain was read", dropped, second.beats_sent);
  bench.add_pool_drops(uint64_t(dropped), queue);
  Job kept = second;
  kept.llrs.erase(kept.llrs.begin(), kept.llrs.begin() + dropped * kBeatLlrs);
  bench.expect_done(kept);
  send_job(bench, second);
  bench.drain(10);
  bench.read_job(jid);
  bench.post(jid, false, 21);
  bench.check_quiet("read end");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after the read end",
                     bench.free_pages(), kPages);
}

// a flush releases every chain of the queue that is not being read
void test_flush(Bench& bench) {
  const int queue = 12;
  std::vector<Job> jobs;
  for (int slot = 0; slot < 6; ++slot) {
    int jid = jid_of(queue, slot);
    bench.post(jid, true, 60 + slot);
    jobs.push_back(bench.make_job(jid, 60 + slot, (slot + 1) * 40 * kBeatLlrs / 6));
  }
  for (int slot = 0; slot < 6; ++slot) {
    Job& job = jobs[slot];
    if (slot < 3) {
      bench.expect_done(job);
      send_job(bench, job);
    } else {
      for (int i = 0; i < job.beats() / 2; ++i) bench.send(bench.next_beat(job));
    }
  }
  bench.drain(20);
  bench.flush(queue);
  bench.drain(120);
  for (int slot = 3; slot < 6; ++slot) {
    Job& job = jobs[slot];
    while (job.beats_sent < job.beats()) {
      Beat beat = bench.next_beat(job);
      beat.expect_pool_drop = true;
      bench.send(beat);
    }
  }
  for (int slot = 0; slot < 6; ++slot) bench.post(jid_of(queue, slot), false, 0);
  bench.check_quiet("flush");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after flush", bench.free_pages(), kPages);

  // a flush of a lower queue that arrives while another queue is walked releases every one
  // of its chains, also those in slots the other walk has passed
  const int first = 9;
  const int second = 4;
  std::vector<Job> held;
  for (int slot = 0; slot < 4; ++slot) {
    int jid = jid_of(second, slot);
    bench.post(jid, true, 70 + slot);
    held.push_back(bench.make_job(jid, 70 + slot, 3 * kBeatLlrs));
    bench.expect_done(held.back());
    send_job(bench, held.back());
  }
  bench.drain(20);
  bench.stats.expect(bench.free_pages() == kPages - 4, bench.cycle(), "pages held before flush",
                     bench.free_pages(), kPages - 4);
  bench.flush(first);
  bench.drain(12);
  bench.flush(second);
  bench.drain(120);
  for (int slot = 0; slot < 4; ++slot) bench.post(jid_of(second, slot), false, 0);
  bench.check_quiet("overlapping flushes");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after overlapping flushes",
                     bench.free_pages(), kPages);
}

// interleaved traffic on every queue, with reads and releases in between
void test_random(Bench& bench, int rounds) {
  struct Live {
    Job job;
    bool released = false;
    bool late = false;
  };
  std::map<int, Live> live;
  int next_slot[kQueues] = {};
  std::vector<int> gen_of(kJobs, 128);
  std::uniform_int_distribution<int> percent(0, 99);
  std::uniform_int_distribution<int> pick_queue(0, kQueues - 1);
  std::uniform_int_distribution<int> size(1, 6 * kPageBeats * kBeatLlrs);

  for (int round = 0; round < rounds; ++round) {
    int queue = pick_queue(bench.rng());
    int open_in_queue = 0;
    for (auto& entry : live) open_in_queue += (entry.first / kSlots) == queue;
    if (open_in_queue < 4 && percent(bench.rng()) < 30) {
      int jid = jid_of(queue, next_slot[queue]);
      next_slot[queue] = (next_slot[queue] + 1) % kSlots;
      if (live.count(jid) == 0) {
        gen_of[jid] = (gen_of[jid] + 1) & 0xff;
        bench.post(jid, true, gen_of[jid]);
        Live item;
        item.job = bench.make_job(jid, gen_of[jid], size(bench.rng()));
        item.late = percent(bench.rng()) < 10;
        live[jid] = item;
      }
    }
    if (live.empty()) continue;

    auto it = live.begin();
    std::advance(it, std::uniform_int_distribution<int>(0, int(live.size()) - 1)(bench.rng()));
    Live& item = it->second;
    Job& job = item.job;
    int jid = it->first;

    if (job.beats_sent < job.beats()) {
      // a job marked late is released part way, and the rest of its stream must be dropped
      if (item.late && !item.released && job.beats_sent * 2 >= job.beats()) {
        bench.drain(6);
        bench.free_job(jid);
        item.released = true;
      }
      int burst = std::uniform_int_distribution<int>(1, 16)(bench.rng());
      for (int i = 0; i < burst && job.beats_sent < job.beats(); ++i) {
        Beat beat = bench.next_beat(job);
        if (beat.last && !item.released) bench.expect_done(job);
        beat.expect_pool_drop = item.released;
        bench.send(beat);
      }
      continue;
    }
    if (item.released) {
      bench.post(jid, false, job.gen);
      live.erase(it);
      continue;
    }
    if (!bench.has_done(jid)) {
      bench.drain(8);
      continue;
    }
    if (percent(bench.rng()) < 80) {
      bench.read_job(jid);
    } else {
      bench.free_job(jid);
    }
    bench.post(jid, false, job.gen);
    live.erase(it);
  }

  // finish what is open
  for (auto& entry : live) {
    Live& item = entry.second;
    while (item.job.beats_sent < item.job.beats()) {
      Beat beat = bench.next_beat(item.job);
      if (beat.last && !item.released) bench.expect_done(item.job);
      beat.expect_pool_drop = item.released;
      bench.send(beat);
    }
  }
  bench.drain(20);
  for (auto& entry : live) {
    if (!entry.second.released) bench.read_job(entry.first);
    bench.post(entry.first, false, entry.second.job.gen);
  }
  bench.check_quiet("random");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after random", bench.free_pages(), kPages);
}

// reset in mid-stream, then a beat in the first cycle after release
void test_reset(Bench& bench) {
  int jid = jid_of(1, 1);
  bench.post(jid, true, 3);
  Job cut = bench.make_job(jid, 3, 300 * kBeatLlrs);
  for (int i = 0; i < 150; ++i) bench.send(bench.next_beat(cut));
  bench.reset(3);
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after reset", bench.free_pages(), kPages);
  Job fresh = bench.make_job(jid, 3, 2 * kBeatLlrs);
  bench.expect_done(fresh);
  send_job(bench, fresh);
  bench.drain(10);
  bench.read_job(jid);
  bench.check_quiet("reset");
}

// look-aside: forward against the share, reservation, bus error, release in flight
void test_look_aside(Bench& bench) {
  const int queue = 4;
  bench.set_share(queue, 8);
  int a = jid_of(queue, 0);
  int b = jid_of(queue, 1);
  int c = jid_of(queue, 2);
  Job job_a = bench.make_job(a, 0, 3 * kPageBeats * kBeatLlrs);
  Job job_b = bench.make_job(b, 0, 3 * kPageBeats * kBeatLlrs - 40);
  Job job_c = bench.make_job(c, 0, 3 * kPageBeats * kBeatLlrs);
  bench.stats.expect(bench.fetch(a, job_a.beats(), 20), bench.cycle(), "fetch a forwarded");
  bench.stats.expect(bench.fetch(b, job_b.beats(), 20), bench.cycle(), "fetch b forwarded");
  bench.stats.expect(!bench.fetch(c, job_c.beats(), 50), bench.cycle(), "fetch c held by the share");
  bench.drain(5);
  bench.stats.expect(bench.forwarded.size() == 2, bench.cycle(), "forwarded count", long(bench.forwarded.size()), 2);
  // the first job of an idle queue is sparse, the second is not
  bench.stats.expect(bench.forwarded_sparse.size() == 2 && bench.forwarded_sparse[0] && !bench.forwarded_sparse[1],
                     bench.cycle(), "sparse marks of a and b");
  bench.expect_done(job_a);
  send_job(bench, job_a);
  job_b.error = true;
  bench.expect_done(job_b, true, long(job_b.llrs.size()));
  send_job(bench, job_b);
  bench.drain(10);
  bench.read_job(a);
  bench.free_job(b);
  bench.drain(20);
  bench.stats.expect(bench.fetch(c, job_c.beats(), 50), bench.cycle(), "fetch c after pages return");
  bench.drain(2);
  bench.stats.expect(bench.forwarded_sparse.size() == 3 && bench.forwarded_sparse[2], bench.cycle(),
                     "c sparse once a was read and b released");

  // released while its beats are still arriving, and released before its first beat
  for (int i = 0; i < 40; ++i) bench.send(bench.next_beat(job_c));
  bench.drain(5);
  bench.free_job(c);
  while (job_c.beats_sent < job_c.beats()) {
    Beat beat = bench.next_beat(job_c);
    beat.expect_pool_drop = true;
    bench.send(beat);
  }
  int d = jid_of(queue, 3);
  Job job_d = bench.make_job(d, 0, 2 * kPageBeats * kBeatLlrs);
  bench.stats.expect(bench.fetch(d, job_d.beats(), 20), bench.cycle(), "fetch d");
  bench.free_job(d);
  while (job_d.beats_sent < job_d.beats()) {
    Beat beat = bench.next_beat(job_d);
    beat.expect_pool_drop = true;
    bench.send(beat);
  }
  bench.drain(10);

  // every reservation is back: a job of the whole share is forwarded and completes
  int e = jid_of(queue, 4);
  Job job_e = bench.make_job(e, 0, 8 * kPageBeats * kBeatLlrs);
  bench.stats.expect(bench.fetch(e, job_e.beats(), 20), bench.cycle(), "fetch of the whole share");
  bench.drain(2);
  bench.stats.expect(!bench.forwarded_sparse.empty() && bench.forwarded_sparse.back(), bench.cycle(),
                     "e sparse with every page back");
  bench.expect_done(job_e);
  send_job(bench, job_e);
  bench.drain(10);
  bench.read_job(e);
  bench.set_share(queue, 32);
  bench.check_quiet("look-aside");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after look-aside", bench.free_pages(),
                     kPages);
}

// released twice before any beat: the later generation is the stale one; a flush forgets
// such a job, so a stream of the released generation then starts a new chain
void test_released_early(Bench& bench) {
  int twice = jid_of(6, 10);
  bench.post(twice, true, 50);
  bench.free_job(twice);
  bench.post(twice, true, 51);
  bench.free_job(twice);
  Job stale = bench.make_job(twice, 51, 3 * kBeatLlrs);
  while (stale.beats_sent < stale.beats()) {
    Beat beat = bench.next_beat(stale);
    beat.expect_pool_drop = true;
    bench.send(beat);
  }
  bench.post(twice, true, 52);
  Job after = bench.make_job(twice, 52, 2 * kBeatLlrs + 9);
  bench.expect_done(after);
  send_job(bench, after);
  bench.drain(10);
  bench.read_job(twice);
  bench.post(twice, false, 52);

  const int queue = 8;
  int forgotten = jid_of(queue, 3);
  bench.post(forgotten, true, 60);
  bench.free_job(forgotten);
  bench.drain(4);
  bench.flush(queue);
  bench.drain(40);
  Job again = bench.make_job(forgotten, 60, 4 * kBeatLlrs);
  bench.expect_done(again);
  send_job(bench, again);
  bench.drain(10);
  bench.read_job(forgotten);
  bench.post(forgotten, false, 60);
  bench.check_quiet("released early");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after early releases", bench.free_pages(),
                     kPages);
}

// a job of one beat, and chains at the 64-page limit whose LLR count saturates
void test_chain_limits(Bench& bench) {
  int single = jid_of(2, 17);
  bench.post(single, true, 90);
  Job one = bench.make_job(single, 90, 20);
  bench.expect_done(one);
  send_job(bench, one);
  bench.drain(10);
  bench.read_job(single);
  bench.post(single, false, 90);

  const int queue = 10;
  const long llrs_max = (1L << 17) - 1;
  bench.set_share(queue, 65);
  int full = jid_of(queue, 0);
  bench.post(full, true, 91);
  Job whole = bench.make_job(full, 91, 64 * kPageBeats * kBeatLlrs);
  bench.expect_done(whole, false, llrs_max);
  send_job(bench, whole);
  bench.drain(10);
  bench.read_job(full);
  bench.post(full, false, 91);

  // the first beat past 64 pages overruns the chain although the share has room
  int over = jid_of(queue, 1);
  bench.post(over, true, 92);
  Job longer = bench.make_job(over, 92, (64 * kPageBeats + 2) * kBeatLlrs);
  bench.expect_done(longer, true, llrs_max);
  while (longer.beats_sent < longer.beats()) {
    Beat beat = bench.next_beat(longer);
    beat.expect_pool_drop = longer.beats_sent > 64 * kPageBeats;
    bench.send(beat);
  }
  bench.drain(10);
  bench.free_job(over);
  bench.post(over, false, 92);
  bench.set_share(queue, 32);
  bench.check_quiet("chain limits");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after chain limits", bench.free_pages(),
                     kPages);
}

// random beat sizes of 1 to 32 that add up to exactly total
std::vector<int> sizes_to(std::mt19937& rng, int total) {
  std::vector<int> sizes;
  while (total > 0) {
    int size = std::uniform_int_distribution<int>(1, std::min(total, kBeatLlrs))(rng);
    sizes.push_back(size);
    total -= size;
  }
  return sizes;
}

// A job of random beat sizes whose last beat follows `prefix` LLRs. With spill set, the last
// beat overflows the packed beat that the prefix leaves partial.
Job split_job(Bench& bench, int jid, int gen, int prefix, bool spill) {
  std::mt19937& rng = bench.rng();
  int part = prefix % kBeatLlrs;
  int last = spill ? std::uniform_int_distribution<int>(kBeatLlrs + 1 - part, kBeatLlrs)(rng)
                   : std::uniform_int_distribution<int>(1, part == 0 ? kBeatLlrs : kBeatLlrs - part)(rng);
  Job job = bench.make_job(jid, gen, prefix + last);
  job.sizes = sizes_to(rng, prefix);
  job.sizes.push_back(last);
  return job;
}

// a prefix that leaves a partial packed beat
int partial_prefix(std::mt19937& rng, int low, int high) {
  int prefix = 0;
  do {
    prefix = std::uniform_int_distribution<int>(low, high)(rng);
  } while (prefix % kBeatLlrs == 0);
  return prefix;
}

// Beats of the jobs interleaved one per cycle in random order, and with the given chance the
// next beat belongs to the job of the beat before. With hold_last set, every last beat waits
// until all other beats are sent, and the last beats then follow back to back.
void send_interleaved(Bench& bench, std::vector<Job>& jobs, int repeat_percent, bool hold_last) {
  std::uniform_int_distribution<int> percent(0, 99);
  int previous = -1;
  for (;;) {
    std::vector<int> ready;
    for (int i = 0; i < int(jobs.size()); ++i) {
      int left = jobs[i].beats() - jobs[i].beats_sent;
      if (left > (hold_last ? 1 : 0)) ready.push_back(i);
    }
    if (ready.empty()) break;
    int pick = ready[std::uniform_int_distribution<int>(0, int(ready.size()) - 1)(bench.rng())];
    if (previous >= 0 && std::find(ready.begin(), ready.end(), previous) != ready.end() &&
        percent(bench.rng()) < repeat_percent) {
      pick = previous;
    }
    bench.send(bench.next_beat(jobs[pick]));
    previous = pick;
  }
  if (!hold_last) return;
  std::vector<int> order(jobs.size());
  for (int i = 0; i < int(order.size()); ++i) order[i] = i;
  std::shuffle(order.begin(), order.end(), bench.rng());
  for (int i : order) {
    if (jobs[i].beats_sent < jobs[i].beats()) bench.send(bench.next_beat(jobs[i]));
  }
}

// Beats of 1 to 32 LLRs before the last, on many slots at once. The chain read back must hold
// each job's LLRs packed 32 to a beat in the order sent, whatever the split.
void test_split_beats(Bench& bench) {
  std::mt19937& rng = bench.rng();
  std::uniform_int_distribution<int> percent(0, 99);

  // every slot holds a partial beat, then all 512 last beats overflow it back to back
  if (TB_INLINE) {
    std::vector<Job> jobs;
    for (int jid = 0; jid < kJobs; ++jid) {
      bench.post(jid, true, 0xe0);
      jobs.push_back(split_job(bench, jid, 0xe0, partial_prefix(rng, 1, 60 * kBeatLlrs), true));
      bench.expect_done(jobs.back());
    }
    send_interleaved(bench, jobs, 25, true);
    bench.drain(10);
    for (const Job& job : jobs) bench.read_job(job.jid);
    for (const Job& job : jobs) bench.post(job.jid, false, job.gen);
    bench.check_quiet("every slot split");
    bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after every slot split",
                       bench.free_pages(), kPages);
  }

  // Longer jobs of three per queue, some whose last beat spills into a new page and some
  // ending in whole beats, with last beats among the other jobs' beats.
  const int queues = TB_INLINE ? kQueues : 4;
  std::vector<Job> jobs;
  for (int queue = 0; queue < queues; ++queue) {
    for (int slot = 0; slot < 3; ++slot) {
      int jid = jid_of(queue, 24 + slot);
      int kind = percent(rng) % 4;
      Job job;
      if (kind == 0) {
        int pages = std::uniform_int_distribution<int>(1, 3)(rng);
        int short_by = std::uniform_int_distribution<int>(1, kBeatLlrs - 1)(rng);
        job = split_job(bench, jid, 0xe1, pages * kPageBeats * kBeatLlrs - short_by, true);
      } else if (kind == 1) {
        job = split_job(bench, jid, 0xe1, partial_prefix(rng, 1, 4 * kPageBeats * kBeatLlrs), true);
      } else if (kind == 2) {
        job = split_job(bench, jid, 0xe1, std::uniform_int_distribution<int>(0, 4 * kPageBeats * kBeatLlrs)(rng),
                        false);
      } else {
        job = bench.make_job(jid, 0xe1, std::uniform_int_distribution<int>(1, 4 * kPageBeats * kBeatLlrs)(rng));
      }
      if (TB_INLINE) {
        bench.post(jid, true, 0xe1);
      } else {
        // the request names the job's beats of 32 LLRs, not the beats as sent
        int packed = int((job.llrs.size() + kBeatLlrs - 1) / kBeatLlrs);
        bench.stats.expect(bench.fetch(jid, packed, 20), bench.cycle(), "fetch of a split job", jid);
      }
      bench.expect_done(job);
      jobs.push_back(job);
    }
  }
  send_interleaved(bench, jobs, 25, false);
  bench.drain(10);
  for (const Job& job : jobs) bench.read_job(job.jid);
  if (TB_INLINE) {
    for (const Job& job : jobs) bench.post(job.jid, false, job.gen);
  }
  bench.check_quiet("split jobs across queues");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after split jobs", bench.free_pages(),
                     kPages);
  if (!TB_INLINE) return;

  // A partial beat left by a chain that a new generation replaces or that is released must
  // not reach the next chain of the slot.
  int replaced = jid_of(4, 28);
  int released = jid_of(5, 28);
  bench.post(replaced, true, 0xe2);
  bench.post(released, true, 0xe2);
  Job cut_a = split_job(bench, replaced, 0xe2, partial_prefix(rng, 100, 3000), true);
  Job cut_b = split_job(bench, released, 0xe2, partial_prefix(rng, 100, 3000), true);
  while (cut_a.beats_sent + 1 < cut_a.beats()) bench.send(bench.next_beat(cut_a));
  while (cut_b.beats_sent + 1 < cut_b.beats()) bench.send(bench.next_beat(cut_b));
  bench.drain(5);
  bench.post(replaced, true, 0xe3);
  bench.free_job(released, 0xe2);
  bench.post(released, true, 0xe3);
  std::vector<Job> next;
  next.push_back(split_job(bench, replaced, 0xe3, partial_prefix(rng, 1, 3000), true));
  next.push_back(split_job(bench, released, 0xe3, partial_prefix(rng, 1, 3000), true));
  for (const Job& job : next) bench.expect_done(job);
  send_interleaved(bench, next, 25, false);
  bench.drain(10);
  for (const Job& job : next) bench.read_job(job.jid);
  for (const Job& job : next) bench.post(job.jid, false, job.gen);
  bench.check_quiet("partial beat of a replaced chain");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after replaced chains", bench.free_pages(),
                     kPages);
}

// A release of an open chain, with the first beat of the slot's next generation taken in
// the same cycle and the rest following in every cycle: the new chain starts with that beat.
void test_release_reuse(Bench& bench) {
  const int queue = 13;
  int jid = jid_of(queue, 5);
  bench.post(jid, true, 30);
  Job old = bench.make_job(jid, 30, 200 * kBeatLlrs);
  for (int i = 0; i < 100; ++i) bench.send(bench.next_beat(old));
  bench.drain(5);
  bench.post(jid, true, 31);
  Job next = bench.make_job(jid, 31, 40 * kBeatLlrs);
  bench.expect_done(next);
  // a beat reaches the pool two cycles after the stream presents it
  bench.each_cycle = [&] {
    if (next.beats_sent < next.beats()) bench.drive(bench.next_beat(next));
  };
  bench.drain(2);
  bench.free_job(jid, 30);
  while (next.beats_sent < next.beats()) bench.step();
  bench.each_cycle = nullptr;
  bench.drain(10);
  bench.read_job(jid);
  bench.post(jid, false, 31);
  bench.check_quiet("release and reuse");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after release and reuse",
                     bench.free_pages(), kPages);
}

// look-aside: beats of jobs of two queues arrive in interleaved bursts of up to 32 beats, as
// the LLR fetch sends them
void test_look_aside_interleave(Bench& bench) {
  int x = jid_of(2, 7);
  int y = jid_of(3, 9);
  Job job_x = bench.make_job(x, 0, 150 * kBeatLlrs - 5);
  Job job_y = bench.make_job(y, 0, 70 * kBeatLlrs);
  bench.stats.expect(bench.fetch(x, job_x.beats(), 20), bench.cycle(), "fetch x forwarded");
  bench.stats.expect(bench.fetch(y, job_y.beats(), 20), bench.cycle(), "fetch y forwarded");
  bench.expect_done(job_x);
  bench.expect_done(job_y);
  int piece = 0;
  while (job_x.beats_sent < job_x.beats() || job_y.beats_sent < job_y.beats()) {
    Job& job = (piece++ % 2 == 0) ? job_x : job_y;
    int beats = 1 + (piece * 7) % 32;
    for (int i = 0; i < beats && job.beats_sent < job.beats(); ++i) bench.send(bench.next_beat(job));
  }
  bench.drain(10);
  bench.read_job(x);
  bench.read_job(y);
  bench.check_quiet("look-aside interleave");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after interleave", bench.free_pages(),
                     kPages);
}

// look-aside corners: beats without a forwarded request, a late beat, one-beat jobs, a
// held output register and a flush of every state
void test_look_aside_corners(Bench& bench) {
  const int queue = 5;
  bench.set_share(queue, 8);

  int never = jid_of(queue, 9);
  Job stray = bench.make_job(never, 0, 2 * kBeatLlrs);
  while (stray.beats_sent < stray.beats()) {
    Beat beat = bench.next_beat(stray);
    beat.expect_pool_drop = true;
    bench.send(beat);
  }

  int single = jid_of(queue, 10);
  Job one = bench.make_job(single, 0, 7);
  bench.stats.expect(bench.fetch(single, 1, 20), bench.cycle(), "fetch of one beat");
  bench.expect_done(one);
  send_job(bench, one);
  bench.drain(5);
  Job late = bench.make_job(single, 0, kBeatLlrs);
  Beat extra = bench.next_beat(late);
  extra.expect_pool_drop = true;
  bench.send(extra);
  bench.drain(5);
  bench.read_job(single);

  // released before its only beat, in the slot of the one-page chain above
  // (unit-llr_pool-zombie_single puts a longer chain there first)
  Job dropped = bench.make_job(single, 0, 30);
  bench.stats.expect(bench.fetch(single, 1, 20), bench.cycle(), "fetch of one beat released early");
  bench.free_job(single);
  Beat only = bench.next_beat(dropped);
  only.expect_pool_drop = true;
  bench.send(only);
  bench.drain(10);

  // every reservation is back
  int whole = jid_of(queue, 13);
  Job share = bench.make_job(whole, 0, 8 * kPageBeats * kBeatLlrs);
  bench.stats.expect(bench.fetch(whole, share.beats(), 20), bench.cycle(), "fetch of the whole share after corners");
  bench.expect_done(share);
  send_job(bench, share);
  bench.drain(10);
  bench.read_job(whole);

  // one request waits in the output register while the fetch engine is not ready
  bench.forwarded.clear();
  bench.forwarded_sparse.clear();
  bench.set_llr_fetch_ready(false);
  int first = jid_of(queue, 14);
  int second = jid_of(queue, 15);
  bench.stats.expect(bench.fetch(first, 64, 20), bench.cycle(), "first request taken while held");
  bench.stats.expect(!bench.fetch(second, 64, 20), bench.cycle(), "second request waits for the register");
  bench.set_llr_fetch_ready(true);
  bench.stats.expect(bench.fetch(second, 64, 20), bench.cycle(), "second request after the register empties");
  bench.drain(5);
  bench.stats.expect(bench.forwarded.size() == 2, bench.cycle(), "requests forwarded", long(bench.forwarded.size()),
                     2);
  if (bench.forwarded.size() == 2) {
    bench.stats.expect(bench.forwarded[0].first == first && bench.forwarded[1].first == second, bench.cycle(),
                       "forward order", bench.forwarded[0].first, first);
  }
  for (int jid : {first, second}) {
    bench.free_job(jid);
    Job unused = bench.make_job(jid, 0, kPageBeats * kBeatLlrs);
    while (unused.beats_sent < unused.beats()) {
      Beat beat = bench.next_beat(unused);
      beat.expect_pool_drop = true;
      bench.send(beat);
    }
  }
  bench.drain(10);

  // a flush finds one chain in each state; a released chain stays closed until its last beat
  Job complete = bench.make_job(jid_of(queue, 0), 0, kPageBeats * kBeatLlrs);
  Job open = bench.make_job(jid_of(queue, 1), 0, 2 * kPageBeats * kBeatLlrs);
  Job reserved = bench.make_job(jid_of(queue, 2), 0, kPageBeats * kBeatLlrs);
  Job zombie = bench.make_job(jid_of(queue, 3), 0, kPageBeats * kBeatLlrs);
  Job discard = bench.make_job(jid_of(queue, 4), 0, kPageBeats * kBeatLlrs);
  for (Job* job : {&complete, &open, &reserved, &zombie, &discard}) {
    bench.stats.expect(bench.fetch(job->jid, job->beats(), 20), bench.cycle(), "fetch before the flush", job->jid);
  }
  bench.expect_done(complete);
  send_job(bench, complete);
  for (int i = 0; i < 10; ++i) bench.send(bench.next_beat(open));
  bench.free_job(zombie.jid);
  for (int i = 0; i < 5; ++i) bench.send(bench.next_beat(discard));
  bench.drain(5);
  bench.free_job(discard.jid);
  bench.drain(10);
  bench.flush(queue);
  bench.drain(60);
  for (Job* job : {&open, &reserved, &zombie, &discard}) {
    while (job->beats_sent < job->beats()) {
      Beat beat = bench.next_beat(*job);
      beat.expect_pool_drop = true;
      bench.send(beat);
    }
  }
  bench.drain(10);
  int after = jid_of(queue, 20);
  Job last = bench.make_job(after, 0, 8 * kPageBeats * kBeatLlrs);
  bench.stats.expect(bench.fetch(after, last.beats(), 20), bench.cycle(), "fetch of the whole share after the flush");
  bench.expect_done(last);
  send_job(bench, last);
  bench.drain(10);
  bench.read_job(after);
  bench.set_share(queue, 32);
  bench.check_quiet("look-aside corners");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after look-aside corners",
                     bench.free_pages(), kPages);
}

// A one-beat job released before its beat, in a slot whose last chain held three pages:
// the beat is dropped and the reservation returns.
void test_zombie_single(Bench& bench) {
  const int queue = 6;
  bench.set_share(queue, 4);
  int jid = jid_of(queue, 7);
  Job before = bench.make_job(jid, 0, 3 * kPageBeats * kBeatLlrs);
  bench.stats.expect(bench.fetch(jid, before.beats(), 20), bench.cycle(), "fetch of the earlier job");
  bench.expect_done(before);
  send_job(bench, before);
  bench.drain(10);
  bench.read_job(jid);
  Job single = bench.make_job(jid, 0, 12);
  bench.stats.expect(bench.fetch(jid, 1, 20), bench.cycle(), "fetch of one beat");
  bench.free_job(jid);
  Beat only = bench.next_beat(single);
  only.expect_pool_drop = true;
  bench.send(only);
  bench.drain(10);
  int whole = jid_of(queue, 8);
  Job share = bench.make_job(whole, 0, 4 * kPageBeats * kBeatLlrs);
  bench.stats.expect(bench.fetch(whole, share.beats(), 20), bench.cycle(), "fetch of the whole share");
  bench.expect_done(share);
  send_job(bench, share);
  bench.drain(10);
  bench.read_job(whole);
  bench.check_quiet("one-beat job released early");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after the early release",
                     bench.free_pages(), kPages);
}

// A request taken in the same cycle as the first beat of its job, in a slot whose last
// request reserved three pages: the chain starts with that beat, and after the job's one
// beat the queue's reservation is back to zero.
void test_fetch_with_beat(Bench& bench) {
  const int queue = 7;
  bench.set_share(queue, 4);
  int jid = jid_of(queue, 2);
  Job before = bench.make_job(jid, 0, 3 * kPageBeats * kBeatLlrs);
  bench.stats.expect(bench.fetch(jid, before.beats(), 20), bench.cycle(), "fetch of the earlier job");
  bench.expect_done(before);
  send_job(bench, before);
  bench.drain(10);
  bench.read_job(jid);
  Job single = bench.make_job(jid, 0, 25);
  bench.expect_done(single);
  bench.stats.expect(bench.fetch_with_beat(jid, 1, bench.next_beat(single), 20), bench.cycle(),
                     "request taken with the first beat");
  bench.drain(10);
  bench.read_job(jid);
  int whole = jid_of(queue, 3);
  Job share = bench.make_job(whole, 0, 4 * kPageBeats * kBeatLlrs);
  bool forwarded = bench.fetch(whole, share.beats(), 20);
  bench.stats.expect(forwarded, bench.cycle(), "fetch of the whole share");
  if (forwarded) {
    bench.expect_done(share);
    send_job(bench, share);
    bench.drain(10);
    bench.read_job(whole);
  }
  bench.check_quiet("request with its first beat");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after the request with its beat",
                     bench.free_pages(), kPages);
}

// A release in the cycle after a beat of the chain was taken: the beat has already been
// applied, so only the beats after the release are dropped.
void test_release_after_beat(Bench& bench) {
  const int queue = 9;
  bench.set_share(queue, 4);
  int jid = jid_of(queue, 6);
  Job job = bench.make_job(jid, 0, 2 * kPageBeats * kBeatLlrs);
  bench.stats.expect(bench.fetch(jid, job.beats(), 20), bench.cycle(), "fetch before the release");
  for (int i = 0; i < 5; ++i) bench.send(bench.next_beat(job));
  bench.free_job(jid);
  while (job.beats_sent < job.beats()) {
    Beat beat = bench.next_beat(job);
    beat.expect_pool_drop = true;
    bench.send(beat);
  }
  bench.drain(10);
  int whole = jid_of(queue, 7);
  Job share = bench.make_job(whole, 0, 4 * kPageBeats * kBeatLlrs);
  bool forwarded = bench.fetch(whole, share.beats(), 20);
  bench.stats.expect(forwarded, bench.cycle(), "fetch of the whole share");
  if (forwarded) {
    bench.expect_done(share);
    send_job(bench, share);
    bench.drain(10);
    bench.read_job(whole);
  }
  bench.check_quiet("release after a beat");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after the release", bench.free_pages(),
                     kPages);
}

// Chains A and B of one queue are released in consecutive cycles, and the first beat of
// B's next generation reaches the pool in the cycle of B's release, so it starts a new chain
// while the release of A is still returning pages. With release_new set, the new job is
// released two cycles after B, and its beats from that cycle on are dropped.
void test_release_pending(Bench& bench, bool release_new) {
  const int queue = 3;
  const int stored_beats = 70;
  const int new_beats = 40;
  int a = jid_of(queue, 11);
  int b = jid_of(queue, 12);
  bench.post(a, true, 40);
  bench.post(b, true, 50);
  Job old_a = bench.make_job(a, 40, 100 * kBeatLlrs);
  Job old_b = bench.make_job(b, 50, 100 * kBeatLlrs);
  for (int i = 0; i < stored_beats; ++i) {
    bench.send(bench.next_beat(old_a));
    bench.send(bench.next_beat(old_b));
  }
  bench.drain(5);
  bench.stats.expect(bench.free_pages() == kPages - 4, bench.cycle(), "pages held by the open chains",
                     bench.free_pages(), kPages - 4);

  bench.post(b, true, 51);
  Job next = bench.make_job(b, 51, new_beats * kBeatLlrs);
  if (!release_new) bench.expect_done(next);
  // a beat reaches the pool two cycles after the stream presents it
  bench.each_cycle = [&] {
    if (next.beats_sent < next.beats()) bench.drive(bench.next_beat(next));
  };
  bench.step();
  bench.free_job(a, 40);
  bench.free_job(b, 50);
  if (release_new) {
    bench.step();
    bench.free_job(b, 51);
    bench.add_pool_drops(uint64_t(new_beats - 2), queue);
  }
  while (next.beats_sent < next.beats()) bench.step();
  bench.each_cycle = nullptr;
  bench.drain(10);
  if (!release_new) bench.read_job(b);
  bench.post(a, false, 40);
  bench.post(b, false, 51);
  bench.check_quiet(release_new ? "new chain released" : "new chain with releases pending");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after the pending releases",
                     bench.free_pages(), kPages);
}

// A slot's next job released before any of its beats, after the chain of the job before it
// was read to its end or released while open or complete. Every late beat of the released
// generation is dropped, its last beat included, and the generation after it is stored and
// read back. With read_end set, the release comes in the first cycle after the read ends.
enum class Before { read, released_open, released_complete };

struct AfterRead {
  const char* name;
  int queue;
  int slot;
  Before before;
  int gap;
  int late_llrs;
};

void test_release_after_read(Bench& bench, bool read_end) {
  const std::vector<AfterRead> variants =
      read_end ? std::vector<AfterRead>{
                     {"read, release in the first cycle after the read end", 14, 10, Before::read, 0, 70 * kBeatLlrs},
                     {"read, one late beat, release in the first cycle after the read end", 14, 11, Before::read, 0,
                      17},
                 }
               : std::vector<AfterRead>{
                     {"read, release in the second cycle after the read end", 14, 3, Before::read, 1, 70 * kBeatLlrs},
                     {"read, release later", 14, 4, Before::read, 20, 3 * kBeatLlrs - 11},
                     {"read, one late beat", 14, 5, Before::read, 1, 17},
                     {"open, releases in consecutive cycles", 15, 6, Before::released_open, 0, 70 * kBeatLlrs},
                     {"open, releases apart", 15, 7, Before::released_open, 20, 5 * kBeatLlrs},
                     {"complete, releases in consecutive cycles", 15, 8, Before::released_complete, 0,
                      2 * kBeatLlrs},
                     {"complete, releases apart", 15, 9, Before::released_complete, 20, 1},
                 };
  int gen = 100;
  for (const AfterRead& variant : variants) {
    uint64_t mismatches = bench.stats.mismatches;
    int jid = jid_of(variant.queue, variant.slot);
    int gen0 = gen++;
    int gen1 = gen++;
    int gen2 = gen++;

    // previous job of the slot
    bench.post(jid, true, gen0);
    Job previous = bench.make_job(jid, gen0, 150 * kBeatLlrs);
    if (variant.before == Before::released_open) {
      for (int i = 0; i < 100; ++i) bench.send(bench.next_beat(previous));
      bench.drain(5);
      bench.post(jid, true, gen1);
      bench.free_job(jid, gen0);
    } else {
      bench.expect_done(previous);
      send_job(bench, previous);
      bench.drain(10);
      if (variant.before == Before::read) {
        bench.read_job(jid);
      } else {
        bench.post(jid, true, gen1);
        bench.free_job(jid, gen0);
      }
    }

    // the next job is released before its first beat
    bench.drain(variant.gap);
    bench.free_job(jid, gen1);
    if (variant.before == Before::read) bench.post(jid, true, gen1);
    Job late = bench.make_job(jid, gen1, variant.late_llrs);
    while (late.beats_sent < late.beats()) {
      Beat beat = bench.next_beat(late);
      beat.expect_pool_drop = true;
      bench.send(beat);
    }
    bench.drain(20);
    bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after the late beats", bench.free_pages(),
                       kPages);

    // the generation after it is stored and read back
    bench.post(jid, true, gen2);
    Job next = bench.make_job(jid, gen2, 80 * kBeatLlrs - 5);
    bench.expect_done(next);
    send_job(bench, next);
    bench.drain(10);
    bench.read_job(jid);
    bench.post(jid, false, gen2);
    bench.check_quiet(variant.name);
    bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after the next generation",
                       bench.free_pages(), kPages);
    std::printf("%s: %llu mismatches\n", variant.name,
                (unsigned long long)(bench.stats.mismatches - mismatches));
  }
}

// A one-beat job and a 70-beat job, each released in the cycle after its last beat was
// taken: neither completes, nothing is dropped, and the pages and reservations return.
void test_release_after_last(Bench& bench) {
  const int queue = 11;
  bench.set_share(queue, 4);
  int jid = jid_of(queue, 21);
  Job single = bench.make_job(jid, 0, 9);
  Job longer = bench.make_job(jid, 0, 70 * kBeatLlrs);
  for (Job* job : {&single, &longer}) {
    bench.stats.expect(bench.fetch(jid, job->beats(), 20), bench.cycle(), "fetch before the last beat",
                       job->beats());
    send_job(bench, *job);
    bench.free_job(jid);
    bench.drain(10);
  }
  int whole = jid_of(queue, 22);
  Job share = bench.make_job(whole, 0, 4 * kPageBeats * kBeatLlrs);
  bool forwarded = bench.fetch(whole, share.beats(), 20);
  bench.stats.expect(forwarded, bench.cycle(), "fetch of the whole share");
  if (forwarded) {
    bench.expect_done(share);
    send_job(bench, share);
    bench.drain(10);
    bench.read_job(whole);
  }
  bench.set_share(queue, 32);
  bench.check_quiet("release after the last beat");
  bench.stats.expect(bench.free_pages() == kPages, bench.cycle(), "pages after the release after the last beat",
                     bench.free_pages(), kPages);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // assertion failures are counted at the end instead of stopping the run
  context->fatalOnError(false);
  uint32_t seed = 1;
  std::string single_case;
  for (int i = 1; i < argc; ++i) {
    if (std::sscanf(argv[i], "+seed=%u", &seed) == 1) continue;
    if (std::strncmp(argv[i], "+case=", 6) == 0) single_case = argv[i] + 6;
  }
  Bench bench(seed, context.get());
  bench.reset(5);
  for (int jid = 0; jid < kJobs; ++jid) bench.post(jid, false, 0);
  if (!single_case.empty()) {
    // cases run on their own, each in the build it needs
    if (single_case == "release_reuse" && TB_INLINE) {
      test_release_reuse(bench);
    } else if (single_case == "release_pending" && TB_INLINE) {
      test_release_pending(bench, false);
    } else if (single_case == "release_pending_new" && TB_INLINE) {
      test_release_pending(bench, true);
    } else if (single_case == "release_after_read" && TB_INLINE) {
      test_release_after_read(bench, false);
    } else if (single_case == "release_read_end" && TB_INLINE) {
      test_release_after_read(bench, true);
    } else if (single_case == "release_after_last" && !TB_INLINE) {
      test_release_after_last(bench);
    } else if (single_case == "zombie_single" && !TB_INLINE) {
      test_zombie_single(bench);
    } else if (single_case == "fetch_with_beat" && !TB_INLINE) {
      test_fetch_with_beat(bench);
    } else if (single_case == "release_after_beat" && !TB_INLINE) {
      test_release_after_beat(bench);
    } else {
      std::printf("unknown case %s for this build\n", single_case.c_str());
      return 1;
    }
  } else if (TB_INLINE) {
    test_basic(bench);
    test_overrun(bench);
    test_generations(bench);
    test_bad_beats(bench);
    test_flush(bench);
    test_read_end(bench);
    test_random(bench, 6000);
    test_reset(bench);
    test_released_early(bench);
    test_chain_limits(bench);
    test_split_beats(bench);
  } else {
    test_look_aside(bench);
    test_look_aside_interleave(bench);
    test_look_aside_corners(bench);
    test_split_beats(bench);
  }
  bench.stats.expect(!context->gotError(), bench.cycle(), "no assertion failed");
  std::printf("unit-llr_pool%s: %llu checks, %llu mismatches\n", TB_INLINE ? "" : " (look-aside)",
              (unsigned long long)bench.stats.checks, (unsigned long long)bench.stats.mismatches);
  return (bench.stats.mismatches == 0 && bench.stats.checks > 0) ? 0 : 1;
}
