#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <tuple>
#include <vector>

#include "Vgdr_harq_mgr.h"
#include "Vgdr_harq_mgr___024root.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

#ifndef TB_PAGES
#error "TB_PAGES must match the verilated PAGE_COUNT"
#endif

namespace {

constexpr int kPages = TB_PAGES;
constexpr int kQueues = 16;
constexpr int kProcs = 16;
constexpr int kPageWords = 64;
constexpr int kPageLlrs = 2688;
constexpr int kMaxCbPages = 10;
constexpr int kAheadEntries = 8;
constexpr int kActNone = 0;
constexpr int kActCombine = 1;
constexpr int kActAppend = 2;

using Word = std::array<uint32_t, 8>;
using Page = std::array<Word, kPageWords>;
using BlockKey = std::tuple<int, int, int>;          // chain, code block, page slot
using PageKey = std::tuple<int, int, int, int, int>;  // queue, process, chain, block, slot

// bit access to verilated packed structs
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

// field positions, counted from bit 0 of each packed struct in gdr_pkg
struct Req {
  int queue, slot, proc, cb, ndi, harq_en, bg, zc, ncb, pages;
  uint64_t pack() const {
    uint64_t v = 0;
    v |= uint64_t(pages) << 0;
    v |= uint64_t(ncb) << 4;
    v |= uint64_t(zc) << 19;
    v |= uint64_t(bg) << 28;
    v |= uint64_t(harq_en) << 29;
    v |= uint64_t(ndi) << 30;
    v |= uint64_t(cb) << 31;
    v |= uint64_t(proc) << 39;
    v |= uint64_t((queue << 5) | slot) << 43;
    return v;
  }
};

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

struct Job {
  int id = 0;
  int queue = 0, proc = 0, slot = 0, cb = 0;
  int ndi = 0, harq_en = 1, bg = 0, zc = 0, ncb = 0, pages = 0;
  int tx = -1;
  // outcome of the reservation
  bool reserved = false;
  bool accepted = false;
  // free pages seen while the request was presented; a freeing walk only adds to them
  long min_free = -1;
  uint64_t req_cycle = 0, rsp_cycle = 0;
  long free_at_rsp = -1;
  // a job that leaves the scheduler without a reservation (malformed)
  bool retire = false;
  int act = kActNone;
  bool geom = false;
  int chain = -1;
  // front end
  std::vector<int> wb_slots;
  bool suppress = false;
  bool hdr_seen = false;
  bool pf_done = false;
  std::deque<Word> pf_expect;
  int pages_sent = 0;
  bool wb_done = false;
  std::map<int, Page> sent;
  // back end
  int pages_written = 0;
  int acks_pending = 0;
  int acks_done = 0;
  bool flags_applied = false;
  bool error = false;
  bool stale_at_error = false;
  bool drop_expected = false;
  bool done = false;
  // directed checks
  int expect_mask = -1;
  int expect_source = -1;
  // a read ahead of dispatch returned with error set, page slot to the failed words
  bool ahead_error = false;
  std::map<int, std::pair<int, int>> zero_words;
  std::vector<int> pf_slots;
  int pf_index = 0;
  uint64_t first_page_sent = 0, error_returned = 0;
  int done_error = -1, done_stored = -1;
};

struct Tx {
  int queue = 0, proc = 0, count = 0;
  std::vector<int> jobs;  // -1 for a code block that is never dispatched
  int last_slot = 0;
  bool crc_ok = false;
  bool tb_sent = false;
  uint64_t tb_presented = 0, tb_taken = 0;
};

struct Proc {
  bool live = false;
  int ndi = 0, bg = 0, zc = 0, ncb = 0, pages = 0, stored = 0, chain = -1;
  int last_jid = -1;
};

struct Driver {
  bool active = true;
  bool busy = false;
  bool new_tb = true;
  int ndi = 0, count = 0, bg = 0, zc = 0, ncb = 0, pages = 0, tx_count = 0;
  int hold_job = -1;  // an injected error not yet completed holds the process
};

struct ReadOp {
  int job, slot;
  uint32_t addr;
  uint64_t due;
  int word = 0;
  int error_first = -1, error_last = -1;
  bool failed(int at) const { return at >= error_first && at <= error_last; }
};

// an error response planned for the next read of a storage page
struct PlannedError {
  int job, slot, first, last, delay;
};

struct AckOp {
  int job;
  uint64_t due;
  bool error;
};

// a chain detached while jobs of its process were in flight; the design joins it to the free
// list once the jobs reserved on it have completed
struct LagFree {
  int queue, pages, chain;
  std::set<int> jobs;
  uint64_t settled;
};

struct Knobs {
  double p_hdr = 0.6, p_data = 0.7, p_wb = 0.8, p_rd_req = 0.7, p_wr = 0.7, p_done = 1.0, p_tb = 0.5;
  int latency = 40;
  bool fixed_latency = false;
  double p_rd_error = 0.0, p_wr_error = 0.0;
  double p_pipeline = 0.3, p_skip = 0.05, p_geom = 0.03, p_no_harq = 0.05, p_suppress = 0.08;
  int queues = 4, procs = 4;
  bool random_traffic = true;
};

class Bench {
 public:
  Bench(Vgdr_harq_mgr* top, uint64_t seed) : top_(top), rng_(seed) {}

  Stats stats;

  void set_ahead(bool on) { ahead_ = on; }
  uint64_t ahead_busy_cycles() const { return ahead_busy_cycles_; }
  uint64_t ahead_max_pages() const { return ahead_max_pages_; }
  uint64_t ahead_hits() const { return ahead_hits_; }
  uint64_t ahead_hits(int queue) const { return ahead_queue_hits_[queue]; }

  void set_quota(int queue, int pages) { quota_[queue] = pages; }
  // quota writes on the queues of the mask, at random times and in every cycle of a stretch
  void churn_quotas(uint32_t queues) { churn_mask_ = queues; }
  uint64_t lowered_refusals() const { return lowered_refusals_; }
  uint64_t raised_appends() const { return raised_appends_; }
  uint64_t quota_writes() const { return quota_writes_; }
  // the scheduler's engine deficit of a queue, and one estimate for every job (0: by job)
  void set_deficit(int queue, int32_t deficit) { deficit_[queue] = deficit; }
  void clear_deficits() {
    for (int q = 0; q < kQueues; ++q) deficit_[q] = 0;
  }
  void set_estimate(int estimate) { fixed_estimate_ = estimate; }
  // the scheduler makes no reservation while held; jobs are still reported as they enter it
  void hold_reservations(bool on) { hold_res_ = on; }
  // only this queue is reserved (-1: every queue)
  void reserve_only(int queue) { res_queue_ = queue; }
  // a queue flush in progress; jobs already reserved on the queue store nothing
  void set_flush_active(int queue, bool on) {
    if (on) {
      flush_active_ |= 1u << queue;
      for (const auto& [jid, id] : live_jid_)
        if (jobs_[id].queue == queue) jobs_[id].drop_expected = true;
    } else {
      flush_active_ &= ~(1u << queue);
    }
  }
  bool wait_header(int id, int limit) {
    int guard = 0;
    while (!jobs_[id].hdr_seen && guard++ < limit) step();
    return jobs_[id].hdr_seen;
  }
  uint64_t ahead_pages() const { return top_->ahead_pages_o; }
  uint32_t ahead_pending() const { return top_->ahead_pending_o; }
  // written mask of a job's prefetch entry that is still staged, unbound and kept, -1 without one
  long staged_entry_written(int id) const {
    const Job& j = jobs_[id];
    const auto* root = top_->rootp;
    for (int ent = 0; ent < kAheadEntries; ++ent) {
      uint32_t bit = 1u << ent;
      bool staged = (root->gdr_harq_mgr__DOT__g_ahead__DOT__u_ahead__DOT__valid_q & bit)
                    && (root->gdr_harq_mgr__DOT__g_ahead__DOT__u_ahead__DOT__staged_q & bit)
                    && !(root->gdr_harq_mgr__DOT__g_ahead__DOT__u_ahead__DOT__discard_q & bit)
                    && !(root->gdr_harq_mgr__DOT__g_ahead__DOT__u_ahead__DOT__bound_q & bit);
      uint64_t req = root->gdr_harq_mgr__DOT__g_ahead__DOT__u_ahead__DOT__req_q[ent];
      if (staged && get_bits(req, 43, 9) == uint64_t((j.queue << 5) | j.slot))
        return root->gdr_harq_mgr__DOT__g_ahead__DOT__u_ahead__DOT__written_q[ent];
    }
    return -1;
  }
  // storage page of the read request waiting on the back end, -1 without one
  long waiting_read_page() const {
    return top_->hm_rd_req_valid_o ? long(get_bits(top_->hm_rd_req_o, 7, 19) / kPageWords) : -1;
  }
  bool wait_ahead_pages(uint64_t pages, int limit) {
    int guard = 0;
    while (top_->ahead_pages_o != pages && guard++ < limit) step();
    return top_->ahead_pages_o == pages;
  }

  // The next read of a page slot of the job's block, on the chain its process holds now, returns
  // with error set on the words first to last and the given extra latency.
  void fail_next_read(int id, int slot, int first, int last, int delay) {
    const Job& j = jobs_[id];
    const Proc& p = procs_[j.queue][j.proc];
    auto it = page_of_.find({j.queue, j.proc, p.chain, j.cb, slot});
    bool found = p.live && it != page_of_.end();
    stats.expect(found, "planned read error on a written page", cycle_, id, slot);
    if (found) planned_errors_[it->second] = PlannedError{id, slot, first, last, delay};
  }
  int reads_of(const std::set<uint32_t>& pages, uint64_t since) const {
    int count = 0;
    for (const auto& [at, page] : read_log_)
      if (at >= since && pages.count(page)) ++count;
    return count;
  }
  int reads_since(uint64_t since) const {
    int count = 0;
    for (const auto& entry : read_log_)
      if (entry.first >= since) ++count;
    return count;
  }
  bool reads_idle() const { return reads_.empty(); }
  void hold_acks(bool on) { hold_acks_ = on; }
  void hold_tb(bool on) { hold_tb_ = on; }
  Tx& tx_state(int id) { return txs_[id]; }

  // A job reported on ahead_* that leaves the scheduler without a reservation, as a malformed job
  // does. gdr_core reports such a job with harq_en clear.
  int post_unreserved(int queue, int proc, int ndi, int zc, int ncb, int cb, int harq_en) {
    Job job;
    job.id = static_cast<int>(jobs_.size());
    job.queue = queue;
    job.proc = proc;
    job.slot = next_slot(queue);
    job.cb = cb;
    job.ndi = ndi;
    job.harq_en = harq_en;
    job.zc = zc;
    job.ncb = ncb;
    job.pages = (ncb + kPageLlrs - 1) / kPageLlrs;
    job.retire = true;
    posted_[queue].push_back(job.id);
    if (ahead_) accept_fifo_.push_back(job.id);
    jobs_.push_back(job);
    return job.id;
  }

  void reset(int cycles) {
    top_->rst_ni = 0;
    idle_inputs();
    for (int i = 0; i < cycles; ++i) {
      top_->clk_i = 0;
      top_->eval();
      top_->clk_i = 1;
      top_->eval();
      ++cycle_;
    }
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 1;
    clear_state();
  }

  void run(int cycles, const Knobs& knobs) {
    knobs_ = knobs;
    for (int i = 0; i < cycles; ++i) step();
  }

  // drain every job and transport block end, then free every process
  void flush_all() {
    Knobs k = knobs_;
    k.random_traffic = false;
    k.p_rd_error = 0.0;
    k.p_wr_error = 0.0;
    knobs_ = k;
    for (auto& row : drivers_)
      for (auto& d : row) d.active = false;
    int guard = 0;
    while (!quiet() && guard++ < 200000) step();
    stats.expect(quiet(), "drain before flush", cycle_);
    flush_mask_ = 0xffff;
    step();
    for (int q = 0; q < kQueues; ++q) ref_flush(q);
    for (int i = 0; i < 3000; ++i) step();
    stats.expect(top_->free_pages_o == kPages, "all pages free after flush", cycle_, top_->free_pages_o, kPages);
    for (int q = 0; q < kQueues; ++q) stats.expect(used(q) == 0, "queue count zero after flush", cycle_, q, used(q));
    stats.expect(top_->ahead_pages_o == 0 && top_->ahead_pending_o == 0, "prefetch buffer empty when idle", cycle_,
                 top_->ahead_pages_o, top_->ahead_pending_o);
    for (auto& row : drivers_) {
      for (auto& d : row) {
        d.active = true;
        d.new_tb = true;
      }
    }
  }

  // directed transmission of one process; pages[i] lists the page slots written by code block i
  int post_tx(int queue, int proc, int ndi, int zc, int ncb, const std::vector<std::vector<int>>& pages,
              const std::vector<bool>& skip, bool crc_ok) {
    int tx_id = static_cast<int>(txs_.size());
    Tx tx;
    tx.queue = queue;
    tx.proc = proc;
    tx.count = static_cast<int>(pages.size());
    tx.crc_ok = crc_ok;
    for (std::size_t cb = 0; cb < pages.size(); ++cb) {
      int slot = next_slot(queue);
      tx.last_slot = slot;
      if (!skip.empty() && skip[cb]) {
        tx.jobs.push_back(-1);
        post_retired(queue, slot);
        continue;
      }
      Job job;
      job.id = static_cast<int>(jobs_.size());
      job.queue = queue;
      job.proc = proc;
      job.slot = slot;
      job.cb = static_cast<int>(cb);
      job.ndi = ndi;
      job.bg = 0;
      job.zc = zc;
      job.ncb = ncb;
      job.pages = (ncb + kPageLlrs - 1) / kPageLlrs;
      job.tx = tx_id;
      job.wb_slots = pages[cb];
      tx.jobs.push_back(job.id);
      posted_[queue].push_back(job.id);
      if (ahead_) accept_fifo_.push_back(job.id);
      jobs_.push_back(job);
    }
    txs_.push_back(tx);
    return tx_id;
  }

  Job& job(int id) { return jobs_[id]; }
  const Tx& tx(int id) const { return txs_[id]; }
  bool tx_done(int id) const {
    for (int j : txs_[id].jobs) {
      if (j >= 0 && !jobs_[j].done && !jobs_[j].geom) return false;
    }
    return txs_[id].tb_sent;
  }

  void wait_tx(int id, int limit) {
    int guard = 0;
    while (!tx_done(id) && guard++ < limit) step();
    stats.expect(tx_done(id), "directed transmission completes", cycle_);
  }

  // the front end withholds the write-backs of the jobs given, and every later one queues behind them
  void hold_write_back(int id) { wb_hold_.insert(id); }
  void release_write_back() { wb_hold_.clear(); }
  bool wait_job(int id, int limit) {
    int guard = 0;
    while (!jobs_[id].done && guard++ < limit) step();
    return jobs_[id].done;
  }
  void wait_reserved(int id, int limit) {
    int guard = 0;
    while (!jobs_[id].reserved && guard++ < limit) step();
    stats.expect(jobs_[id].reserved, "directed reservation", cycle_, id);
  }
  // distinct storage pages written for the code block of a job on its current chain
  std::set<uint32_t> block_pages(int id) const {
    const Job& j = jobs_[id];
    std::set<uint32_t> pages;
    for (int s = 0; s < kMaxCbPages; ++s) {
      auto it = page_of_.find({j.queue, j.proc, j.chain, j.cb, s});
      if (it != page_of_.end()) pages.insert(it->second);
    }
    return pages;
  }
  // queue flush of an idle queue; the model frees its chains at once
  void flush_queue(int queue) {
    flush_mask_ = 1u << queue;
    step();
    ref_flush(queue);
  }
  uint64_t free_pages() const { return top_->free_pages_o; }
  void stop_drivers() {
    for (auto& row : drivers_)
      for (auto& d : row) d.active = false;
  }

  void reset_in_traffic() {
    // a reset drops every job in flight; the model restarts from an empty table
    reset(5);
    stats.expect(top_->free_pages_o == kPages, "free pages after reset", cycle_, top_->free_pages_o, kPages);
  }

  // quota counts and parked chains of the design, read through public signals
  long used(int queue) const { return top_->rootp->gdr_harq_mgr__DOT__u_alloc__DOT__used_q[queue]; }
  uint32_t parked_slots() const { return top_->rootp->gdr_harq_mgr__DOT__u_proc__DOT__u_chain__DOT__slot_valid_q; }
  uint64_t most_parked() const { return most_parked_; }

  // With every job done no chain may stay parked, so each queue count must equal the pages of the
  // model's chains of that queue, and the free count the rest of the pool. The written pages of
  // the chains must all differ.
  void check_counts(const char* what) {
    stats.expect(parked_slots() == 0, "no chain parked once its jobs are done", cycle_, parked_slots());
    long total = 0;
    for (int q = 0; q < kQueues; ++q) {
      stats.expect(used(q) == held_[q], what, cycle_, q * 100000L + used(q), held_[q]);
      total += held_[q];
    }
    stats.expect(long(top_->free_pages_o) == kPages - total, "free pages against the model's chains", cycle_,
                 long(top_->free_pages_o), kPages - total);
    long chained = 0;
    for (const auto& row : procs_)
      for (const auto& p : row)
        if (p.live) chained += p.stored * p.pages;
    stats.expect(chained == total, "chain pages against the queue counts of the model", cycle_, chained, total);
    std::set<uint32_t> pages;
    for (const auto& [key, page] : page_of_) pages.insert(page);
    stats.expect(pages.size() == page_of_.size(), "written page in two chains", cycle_, long(pages.size()),
                 long(page_of_.size()));
  }

  uint64_t cycle() const { return cycle_; }
  uint64_t jobs_done() const { return jobs_done_; }
  uint64_t combines() const { return combines_; }
  uint64_t appends() const { return appends_; }
  uint64_t refusals() const { return refusals_; }
  uint64_t errors() const { return errors_; }
  uint64_t either_actions() const { return either_actions_; }

 private:
  Vgdr_harq_mgr* top_;
  std::mt19937_64 rng_;
  Knobs knobs_;
  uint64_t cycle_ = 0;
  int quota_[kQueues] = {};
  // quota driven from each cycle on, per queue
  std::deque<std::pair<uint64_t, int>> quota_log_[kQueues];
  uint32_t churn_mask_ = 0;
  int stretch_left_ = 0;
  uint64_t lowered_refusals_ = 0, raised_appends_ = 0, quota_writes_ = 0;
  int32_t deficit_[kQueues] = {};
  int fixed_estimate_ = 0;

  std::vector<Job> jobs_;
  std::vector<Tx> txs_;
  Proc procs_[kQueues][kProcs];
  Driver drivers_[kQueues][kProcs];
  std::deque<int> posted_[kQueues];
  // jobs entering and leaving the scheduler, reported only with the prefetch ahead of dispatch on
  bool ahead_ = false;
  bool hold_res_ = false;
  int res_queue_ = -1;
  uint32_t flush_active_ = 0;
  std::deque<int> accept_fifo_;
  std::deque<int> gone_fifo_;
  uint64_t ahead_busy_cycles_ = 0;
  uint64_t ahead_max_pages_ = 0;
  uint64_t ahead_hits_ = 0;
  uint64_t ahead_queue_hits_[kQueues] = {};
  // a job is taken from the buffer after its header and before the next one
  int last_hdr_job_ = -1;
  int slot_counter_[kQueues] = {};
  std::map<int, int> live_jid_;  // jid to job id, for jobs in flight
  int chain_counter_ = 0;
  std::set<BlockKey> written_;
  std::map<BlockKey, Page> contents_;
  std::map<PageKey, uint32_t> page_of_;
  // pages of detached chains, still read by the jobs in flight on them
  std::map<PageKey, uint32_t> retired_;
  std::map<uint32_t, PageKey> owner_of_;
  std::vector<LagFree> lag_;
  int held_[kQueues] = {};
  std::map<uint32_t, PlannedError> planned_errors_;
  std::vector<std::pair<uint64_t, uint32_t>> read_log_;
  bool hold_acks_ = false;
  bool hold_tb_ = false;

  int req_job_ = -1;
  std::deque<int> pf_order_, pf_data_, wb_order_;
  std::deque<std::pair<int, int>> read_expect_;
  std::deque<ReadOp> reads_;
  std::deque<AckOp> acks_;
  std::deque<int> tb_queue_;
  std::vector<Word> wb_beats_;
  std::vector<std::array<int, 4>> wb_meta_;  // page, word, empty, last
  int wb_job_ = -1;
  std::set<int> wb_hold_;
  std::size_t wb_index_ = 0;
  bool wb_presenting_ = false;
  bool tb_presenting_ = false;
  uint32_t flush_mask_ = 0;
  std::map<uint32_t, Word> mem_;

  uint64_t jobs_done_ = 0, combines_ = 0, appends_ = 0, refusals_ = 0, errors_ = 0;
  uint64_t most_parked_ = 0, either_actions_ = 0;

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  // the decode estimate a job carries on ahead_* and gone_*
  int estimate_of(const Job& j) const { return fixed_estimate_ ? fixed_estimate_ : 600 + 40 * j.pages + 10 * (j.slot % 4); }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  void clear_state() {
    for (auto& j : jobs_) {
      if (!j.done) j.done = true;
    }
    for (auto& t : txs_) t.tb_sent = true;
    for (auto& row : procs_)
      for (auto& p : row) p = Proc{};
    for (auto& row : drivers_)
      for (auto& d : row) d = Driver{};
    for (auto& q : posted_) q.clear();
    accept_fifo_.clear();
    gone_fifo_.clear();
    last_hdr_job_ = -1;
    // ring indices restart with the block
    for (int& c : slot_counter_) c = 0;
    live_jid_.clear();
    written_.clear();
    contents_.clear();
    page_of_.clear();
    retired_.clear();
    owner_of_.clear();
    lag_.clear();
    for (int& h : held_) h = 0;
    req_job_ = -1;
    pf_order_.clear();
    pf_data_.clear();
    wb_order_.clear();
    read_expect_.clear();
    reads_.clear();
    acks_.clear();
    tb_queue_.clear();
    wb_job_ = -1;
    wb_hold_.clear();
    wb_presenting_ = false;
    tb_presenting_ = false;
    flush_mask_ = 0;
    flush_active_ = 0;
    planned_errors_.clear();
    read_log_.clear();
    hold_acks_ = false;
    hold_tb_ = false;
  }

  int next_slot(int queue) { return slot_counter_[queue]++ % 32; }

  // a skipped code block still occupies its ring slot and passes the scheduler in ring order
  void post_retired(int queue, int slot) {
    if (!ahead_) return;
    Job job;
    job.id = static_cast<int>(jobs_.size());
    job.queue = queue;
    job.slot = slot;
    job.harq_en = 0;
    job.retire = true;
    posted_[queue].push_back(job.id);
    accept_fifo_.push_back(job.id);
    jobs_.push_back(job);
  }

  bool quiet() const {
    if (req_job_ >= 0 || !tb_queue_.empty() || wb_job_ >= 0) return false;
    if (!gone_fifo_.empty() || !reads_.empty()) return false;
    for (const auto& q : posted_)
      if (!q.empty()) return false;
    for (const auto& j : jobs_)
      if (j.reserved && !j.geom && !j.done) return false;
    for (const auto& t : txs_)
      if (!t.tb_sent) return false;
    return top_->harq_idle_o == 0xffff;
  }

  void idle_inputs() {
    top_->req_valid_i = 0;
    top_->ahead_valid_i = 0;
    top_->gone_valid_i = 0;
    top_->pf_hdr_ready_i = 0;
    top_->pf_data_ready_i = 0;
    top_->wb_valid_i = 0;
    top_->done_ready_i = 0;
    top_->tb_valid_i = 0;
    top_->hm_rd_req_ready_i = 0;
    top_->hm_rd_data_valid_i = 0;
    top_->hm_wr_ready_i = 0;
    top_->hm_wr_ack_valid_i = 0;
    top_->hm_wr_ack_error_i = 0;
    top_->flush_free_i = 0;
    top_->flush_active_i = flush_active_;
    top_->harq_pages_i = kPages;
    for (int q = 0; q < kQueues; ++q) {
      for (int w = 0; w < 7; ++w) top_->queue_cfg_i[q][w] = 0;
      set_bits(top_->queue_cfg_i[q], 183, 13, quota_[q]);
      log_quota(q);
      top_->ahead_deficit_i[q] = static_cast<uint32_t>(deficit_[q]);
    }
  }

  // reference frees
  void release_chain(int queue, int proc, const std::set<int>& users) {
    Proc& p = procs_[queue][proc];
    if (!p.live) return;
    int pages = p.stored * p.pages;
    held_[queue] -= pages;
    if (!users.empty()) lag_.push_back(LagFree{queue, pages, p.chain, users, 0});
    for (auto it = page_of_.begin(); it != page_of_.end();) {
      if (std::get<0>(it->first) == queue && std::get<1>(it->first) == proc && std::get<2>(it->first) == p.chain) {
        owner_of_.erase(it->second);
        retired_[it->first] = it->second;
        it = page_of_.erase(it);
      } else {
        ++it;
      }
    }
    p.live = false;
    p.stored = 0;
  }

  std::set<int> users_of(int queue, int proc) const {
    std::set<int> users;
    for (const auto& [jid, id] : live_jid_) {
      const Job& j = jobs_[id];
      if (j.queue == queue && j.proc == proc) users.insert(id);
    }
    return users;
  }

  void ref_flush(int queue) {
    for (int p = 0; p < kProcs; ++p) release_chain(queue, p, users_of(queue, p));
  }

  // A job whose completion the design may already have served: everything but the completion
  // itself has happened.
  bool finishable(const Job& j) const { return j.done || (j.pf_done && j.wb_done && j.acks_pending == 0); }

  // Pages that the design may still count for a queue beyond the model's live chains. A detached
  // chain is surely still counted while a job reserved on it cannot have completed, and surely
  // joined once its last user's completion appeared before the request was presented. A failed
  // job may have dropped its chain before its completion appears.
  void count_bounds(int queue, uint64_t presented, long& low, long& high) {
    low = held_[queue];
    high = held_[queue];
    for (const auto& lag : lag_) {
      if (lag.queue != queue) continue;
      bool pinned = false;
      for (int id : lag.jobs) {
        const Job& j = jobs_[id];
        if (!finishable(j) && j.chain == lag.chain && j.act != kActNone) pinned = true;
      }
      if (pinned) low += lag.pages;
      if (lag.settled == 0 || lag.settled >= presented) high += lag.pages;
    }
    for (int proc : failed_procs(queue)) low -= procs_[queue][proc].stored * procs_[queue][proc].pages;
  }

  // live processes of a queue (all queues with -1) whose current chain a failed job in flight
  // may have dropped
  std::set<int> failed_procs(int queue) const {
    std::set<int> procs;
    for (const auto& [jid, id] : live_jid_) {
      const Job& j = jobs_[id];
      if (queue >= 0 && j.queue != queue) continue;
      const Proc& p = procs_[j.queue][j.proc];
      if (j.error && p.live && j.chain == p.chain) procs.insert(j.queue * kProcs + j.proc);
    }
    if (queue < 0) return procs;
    std::set<int> local;
    for (int key : procs) local.insert(key % kProcs);
    return local;
  }

  // a detached chain settles with the completion of its last user; settled ones are dropped later
  void settle_lag(int id) {
    for (auto it = lag_.begin(); it != lag_.end();) {
      if (it->jobs.count(id) && it->settled == 0) {
        bool running = false;
        for (int user : it->jobs)
          if (!jobs_[user].done) running = true;
        if (!running) it->settled = cycle_;
      }
      if (it->settled != 0 && cycle_ > it->settled + 20000) {
        it = lag_.erase(it);
        continue;
      }
      ++it;
    }
  }

  // chains that the design may still hold parked: detached ones with a user whose completion has
  // not appeared, and live ones that a failed job may have detached already
  long parked_bound() const {
    long bound = 0;
    for (const auto& lag : lag_)
      if (lag.settled == 0) ++bound;
    // the reservation being served detaches before the model sees its response
    if (req_job_ >= 0) {
      const Job& j = jobs_[req_job_];
      const Proc& p = procs_[j.queue][j.proc];
      if (j.harq_en && p.live && p.ndi != j.ndi) ++bound;
    }
    return bound + static_cast<long>(failed_procs(-1).size());
  }

  uint32_t block_mask(int chain, int cb) const {
    uint32_t mask = 0;
    for (int s = 0; s < kMaxCbPages; ++s)
      if (written_.count({chain, cb, s})) mask |= 1u << s;
    return mask;
  }

  // expected column of the highest stored position, by plain division
  int stored_cols(uint32_t mask, int ncb, int zc) const {
    if (mask == 0) return 0;
    int top = 31 - __builtin_clz(mask);
    int end = std::min((top + 1) * kPageLlrs, ncb);
    return (end - 1 + 2 * zc) / zc;
  }

  void mark_error(int id) {
    Job& a = jobs_[id];
    if (a.error) return;
    a.error = true;
    ++errors_;
    drivers_[a.queue][a.proc].hold_job = id;
    bool stale = !(procs_[a.queue][a.proc].live && procs_[a.queue][a.proc].chain == a.chain);
    a.stale_at_error = stale;
    for (const auto& [jid, other] : live_jid_) {
      Job& b = jobs_[other];
      if (other <= id || b.queue != a.queue || b.proc != a.proc) continue;
      bool b_stale = !(procs_[b.queue][b.proc].live && procs_[b.queue][b.proc].chain == b.chain);
      if (b_stale == stale) b.drop_expected = true;
    }
  }

  void log_quota(int queue) {
    auto& log = quota_log_[queue];
    if (log.empty() || log.back().second != quota_[queue]) log.push_back({cycle_, quota_[queue]});
    while (log.size() > 1 && log[1].first + 1000 < cycle_) log.pop_front();
  }

  int quota_at(int queue, uint64_t cycle) const {
    const auto& log = quota_log_[queue];
    int quota = log.empty() ? quota_[queue] : log.front().second;
    for (const auto& [from, value] : log)
      if (from <= cycle) quota = value;
    return quota;
  }

  // Half of the writes land near the model's count of the queue, so that a write between the
  // request and its decision often changes the outcome.
  void drive_quotas() {
    if (churn_mask_ == 0 || !knobs_.random_traffic) return;
    if (stretch_left_ > 0) {
      --stretch_left_;
    } else if (chance(0.002)) {
      stretch_left_ = pick(50, 400);
    }
    for (int q = 0; q < kQueues; ++q) {
      if (!((churn_mask_ >> q) & 1u) || !(stretch_left_ > 0 || chance(0.03))) continue;
      quota_[q] = chance(0.5) ? std::max(0, held_[q] + pick(-6, 14)) : pick(0, 60);
      ++quota_writes_;
    }
  }

  // stimulus
  void drive_stimulus() {
    drive_quotas();
    if (!knobs_.random_traffic) return;
    // the scheduler's deficits move, so the pick order changes under the traffic
    if (ahead_ && chance(0.002)) deficit_[pick(0, knobs_.queues - 1)] = pick(-40000, 40000);
    for (int q = 0; q < knobs_.queues; ++q) {
      for (int p = 0; p < knobs_.procs; ++p) {
        Driver& d = drivers_[q][p];
        if (!d.active || d.busy || !chance(0.02)) continue;
        int open = 0;
        for (const auto& t : txs_)
          if (!t.tb_sent && t.queue == q) open += t.count;
        if (open > 20) continue;
        start_random_tx(q, p);
      }
    }
  }

  void start_random_tx(int q, int p) {
    Driver& d = drivers_[q][p];
    if (d.new_tb) {
      d.new_tb = false;
      d.ndi ^= 1;
      d.count = pick(1, 3);
      d.bg = pick(0, 1);
      static const int sizes[] = {64, 128, 192, 256, 320, 384};
      d.zc = sizes[pick(0, 5)];
      int cols = d.bg == 0 ? 66 : 50;
      d.ncb = std::min(pick(12 * d.zc, cols * d.zc), 25344);
      d.pages = (d.ncb + kPageLlrs - 1) / kPageLlrs;
      d.tx_count = 0;
    }
    int tx_id = static_cast<int>(txs_.size());
    Tx tx;
    tx.queue = q;
    tx.proc = p;
    tx.count = d.count;
    tx.crc_ok = chance(0.45);
    for (int cb = 0; cb < d.count; ++cb) {
      int slot = next_slot(q);
      tx.last_slot = slot;
      if (d.tx_count > 0 && chance(knobs_.p_skip)) {
        tx.jobs.push_back(-1);
        post_retired(q, slot);
        continue;
      }
      Job job;
      job.id = static_cast<int>(jobs_.size());
      job.queue = q;
      job.proc = p;
      job.slot = slot;
      job.cb = cb;
      job.ndi = d.ndi;
      job.harq_en = chance(knobs_.p_no_harq) ? 0 : 1;
      job.bg = d.bg;
      job.zc = d.zc;
      job.ncb = d.ncb;
      job.pages = d.pages;
      if (chance(knobs_.p_geom)) {
        job.zc = d.zc == 384 ? 320 : d.zc + 64;
        job.ncb = std::min(job.ncb, (d.bg == 0 ? 66 : 50) * job.zc);
        job.pages = (job.ncb + kPageLlrs - 1) / kPageLlrs;
      }
      job.tx = tx_id;
      // a transmission covers a window of the circular buffer, possibly wrapping
      int first = pick(0, job.pages - 1);
      int length = pick(1, job.pages);
      for (int i = 0; i < length; ++i) job.wb_slots.push_back((first + i) % job.pages);
      std::sort(job.wb_slots.begin(), job.wb_slots.end());
      job.suppress = chance(knobs_.p_suppress);
      tx.jobs.push_back(job.id);
      posted_[q].push_back(job.id);
      if (ahead_) accept_fifo_.push_back(job.id);
      jobs_.push_back(job);
    }
    txs_.push_back(tx);
    ++d.tx_count;
    d.busy = true;
    if (tx.crc_ok || d.tx_count >= 3) d.new_tb = true;
    // a retransmission may be posted before the previous result is known
    if (!d.new_tb && chance(knobs_.p_pipeline)) d.busy = false;
  }

  void cycle_drive() {
    idle_inputs();

    // reservation request
    if (req_job_ < 0 && !hold_res_) {
      std::vector<int> ready_queues;
      for (int q = 0; q < kQueues; ++q) {
        if (posted_[q].empty() || (res_queue_ >= 0 && q != res_queue_)) continue;
        const Job& j = jobs_[posted_[q].front()];
        if (ahead_ && !j.accepted) continue;
        int hold = drivers_[q][j.proc].hold_job;
        if (hold >= 0 && !jobs_[hold].done) continue;
        int inflight = 0;
        for (const auto& [jid, id] : live_jid_)
          if (jobs_[id].queue == q) ++inflight;
        if (inflight >= 12) continue;
        ready_queues.push_back(q);
      }
      if (!ready_queues.empty() && chance(0.5)) {
        int q = ready_queues[pick(0, static_cast<int>(ready_queues.size()) - 1)];
        int id = posted_[q].front();
        posted_[q].pop_front();
        if (jobs_[id].retire) {
          gone_fifo_.push_back(id);
        } else {
          req_job_ = id;
        }
      }
    }
    if (req_job_ >= 0) {
      const Job& j = jobs_[req_job_];
      Req r{j.queue, j.slot, j.proc, j.cb, j.ndi, j.harq_en, j.bg, j.zc, j.ncb, j.pages};
      top_->req_valid_i = 1;
      top_->req_i = r.pack();
    }

    // scheduler entries and departures, one of each per cycle
    if (ahead_ && !accept_fifo_.empty()) {
      const Job& j = jobs_[accept_fifo_.front()];
      Req r{j.queue, j.slot, j.proc, j.cb, j.ndi, j.harq_en, j.bg, j.zc, j.ncb, j.pages};
      top_->ahead_valid_i = 1;
      top_->ahead_i = r.pack();
      top_->ahead_estimate_i = estimate_of(j);
    }
    if (!gone_fifo_.empty()) {
      const Job& j = jobs_[gone_fifo_.front()];
      top_->gone_valid_i = 1;
      top_->gone_jid_i = (j.queue << 5) | j.slot;
      top_->gone_estimate_i = estimate_of(j);
    }

    // front end
    top_->pf_hdr_ready_i = chance(knobs_.p_hdr);
    top_->pf_data_ready_i = chance(knobs_.p_data);
    if (wb_job_ < 0 && !wb_order_.empty() && jobs_[wb_order_.front()].pf_done && !wb_hold_.count(wb_order_.front())) {
      start_wb(wb_order_.front());
    }
    if (wb_job_ >= 0 && (wb_presenting_ || chance(knobs_.p_wb))) {
      wb_presenting_ = true;
      const Job& j = jobs_[wb_job_];
      const auto& meta = wb_meta_[wb_index_];
      top_->wb_valid_i = 1;
      for (int w = 0; w < 9; ++w) top_->wb_i[w] = 0;
      set_word(top_->wb_i, 0, wb_beats_[wb_index_]);
      set_bits(top_->wb_i, 256, 1, meta[3]);
      set_bits(top_->wb_i, 257, 1, meta[2]);
      set_bits(top_->wb_i, 258, 6, meta[1]);
      set_bits(top_->wb_i, 264, 4, meta[0]);
      set_bits(top_->wb_i, 268, 9, (j.queue << 5) | j.slot);
    }

    // packer
    top_->done_ready_i = chance(knobs_.p_done);
    if (!tb_queue_.empty() && (tb_presenting_ || (!hold_tb_ && chance(knobs_.p_tb)))) {
      tb_presenting_ = true;
      Tx& t = txs_[tb_queue_.front()];
      if (t.tb_presented == 0) t.tb_presented = cycle_;
      top_->tb_valid_i = 1;
      top_->tb_i = (uint32_t(t.crc_ok) << 0) | (uint32_t(t.proc) << 1) | (uint32_t((t.queue << 5) | t.last_slot) << 5);
    }
    top_->flush_free_i = flush_mask_;
    flush_mask_ = 0;

    // storage back end
    top_->hm_rd_req_ready_i = chance(knobs_.p_rd_req);
    top_->hm_wr_ready_i = chance(knobs_.p_wr);
    if (!reads_.empty() && reads_.front().due <= cycle_) {
      const ReadOp& r = reads_.front();
      Word w = read_mem(r.addr + r.word);
      for (int i = 0; i < 9; ++i) top_->hm_rd_data_i[i] = 0;
      set_bits(top_->hm_rd_data_i, 0, 1, r.failed(r.word));
      set_bits(top_->hm_rd_data_i, 1, 1, r.word == kPageWords - 1);
      set_word(top_->hm_rd_data_i, 2, w);
      top_->hm_rd_data_valid_i = 1;
    }
    if (!hold_acks_ && !acks_.empty() && acks_.front().due <= cycle_) {
      top_->hm_wr_ack_valid_i = 1;
      top_->hm_wr_ack_error_i = acks_.front().error;
    }
  }

  Word read_mem(uint32_t addr) {
    auto it = mem_.find(addr);
    if (it != mem_.end()) return it->second;
    Word w{};
    for (int i = 0; i < 8; ++i) w[i] = 0xdead0000u ^ (addr * 2654435761u) ^ (i * 97u);
    return w;
  }

  void start_wb(int id) {
    Job& j = jobs_[id];
    wb_job_ = id;
    wb_index_ = 0;
    wb_beats_.clear();
    wb_meta_.clear();
    bool empty = j.act == kActNone || j.suppress || j.wb_slots.empty();
    if (empty) {
      wb_beats_.push_back(Word{});
      wb_meta_.push_back({0, 0, 1, 1});
      return;
    }
    for (std::size_t i = 0; i < j.wb_slots.size(); ++i) {
      int slot = j.wb_slots[i];
      Page page;
      for (int w = 0; w < kPageWords; ++w) {
        page[w][0] = static_cast<uint32_t>(id);
        page[w][1] = static_cast<uint32_t>((slot << 8) | w);
        for (int k = 2; k < 8; ++k) page[w][k] = static_cast<uint32_t>(rng_());
        wb_beats_.push_back(page[w]);
        bool last = (i + 1 == j.wb_slots.size()) && (w == kPageWords - 1);
        wb_meta_.push_back({slot, w, 0, last ? 1 : 0});
      }
      j.sent[slot] = page;
      contents_[{j.chain, j.cb, slot}] = page;
    }
    j.pages_sent = static_cast<int>(j.wb_slots.size());
  }

  void cycle_observe() {
    // reservation and response
    if (req_job_ >= 0 && top_->req_valid_i) {
      Job& r = jobs_[req_job_];
      long free = static_cast<long>(top_->free_pages_o);
      if (r.min_free < 0) r.req_cycle = cycle_;
      if (r.min_free < 0 || free < r.min_free) r.min_free = free;
    }
    if (top_->rsp_valid_o) {
      stats.expect(req_job_ >= 0 && top_->req_ready_o, "response with its request", cycle_);
      if (req_job_ >= 0) on_response(jobs_[req_job_]);
    }
    if (top_->req_valid_i && top_->req_ready_o) {
      stats.expect(top_->rsp_valid_o, "request accepted with a response", cycle_);
      if (ahead_) gone_fifo_.push_back(req_job_);
      req_job_ = -1;
    }
    if (top_->ahead_valid_i) {
      jobs_[accept_fifo_.front()].accepted = true;
      accept_fifo_.pop_front();
    }
    if (top_->gone_valid_i) gone_fifo_.pop_front();
    if (top_->ahead_pages_o != 0) ++ahead_busy_cycles_;
    if (top_->ahead_hit_o) {
      ++ahead_hits_;
      stats.expect(last_hdr_job_ >= 0, "buffer hit after a header", cycle_);
      if (last_hdr_job_ >= 0) ++ahead_queue_hits_[jobs_[last_hdr_job_].queue];
    }
    ahead_max_pages_ = std::max<uint64_t>(ahead_max_pages_, top_->ahead_pages_o);
    stats.expect(top_->ahead_pages_o <= 24, "prefetch buffer occupancy", cycle_, top_->ahead_pages_o);
    if (!ahead_) stats.expect(top_->ahead_pages_o == 0, "no prefetch without scheduler reports", cycle_);

    // prefetch header and data
    if (top_->pf_hdr_valid_o && top_->pf_hdr_ready_i) on_header();
    if (top_->pf_data_valid_o && top_->pf_data_ready_i) on_data();

    // write-back beat
    if (top_->wb_valid_i && top_->wb_ready_o) {
      wb_presenting_ = false;
      ++wb_index_;
      if (wb_index_ == wb_beats_.size()) {
        jobs_[wb_job_].wb_done = true;
        wb_order_.pop_front();
        wb_job_ = -1;
      }
    }

    // back end
    if (top_->hm_rd_req_valid_o && top_->hm_rd_req_ready_i) on_read_request();
    if (top_->hm_rd_data_valid_i && top_->hm_rd_data_ready_o) {
      ReadOp& r = reads_.front();
      if (r.failed(r.word) && r.job >= 0) on_read_error(jobs_[r.job]);
      if (++r.word == kPageWords) reads_.pop_front();
    }
    if (top_->hm_wr_valid_o && top_->hm_wr_ready_i) on_write();
    if (top_->hm_wr_ack_valid_i) {
      AckOp a = acks_.front();
      acks_.pop_front();
      Job& j = jobs_[a.job];
      --j.acks_pending;
      ++j.acks_done;
      if (a.error) mark_error(a.job);
      apply_flags(j);
    }

    // completion
    if (top_->done_valid_o && top_->done_ready_i) on_done();
    if (top_->tb_valid_i && top_->tb_ready_o) on_tb();

    // transport block ends become due when their jobs are done
    for (std::size_t t = 0; t < txs_.size(); ++t) {
      Tx& tx = txs_[t];
      if (tx.tb_sent) continue;
      bool all_done = true;
      for (int id : tx.jobs) {
        if (id < 0) continue;
        const Job& j = jobs_[id];
        if (!(j.done || (j.reserved && j.geom))) all_done = false;
      }
      if (all_done && std::find(tb_queue_.begin(), tb_queue_.end(), static_cast<int>(t)) == tb_queue_.end()) {
        tb_queue_.push_back(static_cast<int>(t));
      }
    }

    // idle flags against the jobs known to be in flight
    for (int q = 0; q < kQueues; ++q) {
      bool busy = false;
      for (const auto& [jid, id] : live_jid_)
        if (jobs_[id].queue == q && !jobs_[id].wb_done) busy = true;
      if (busy) stats.expect(!((top_->harq_idle_o >> q) & 1), "idle with a job in flight", cycle_, q);
    }
  }

  // A read ahead of dispatch fails the job that is reserved with its entry, so the error is
  // charged once the reservation has set the job's chain.
  void on_read_error(Job& j) {
    if (j.error_returned == 0) j.error_returned = cycle_;
    if (!ahead_ || j.reserved) {
      mark_error(j.id);
    } else {
      j.ahead_error = true;
    }
  }

  void on_response(Job& j) {
    j.reserved = true;
    j.rsp_cycle = cycle_;
    j.free_at_rsp = static_cast<long>(top_->free_pages_o);
    int act = static_cast<int>(get_bits(top_->rsp_o, 8, 2));
    bool geom = get_bits(top_->rsp_o, 7, 1);
    int cols = static_cast<int>(get_bits(top_->rsp_o, 0, 7));
    Proc& p = procs_[j.queue][j.proc];
    int expect_act = kActNone;
    bool expect_geom = false;
    int expect_cols = 0;
    bool append_allowed = false;
    bool none_allowed = false;
    const char* what = "harq action";

    if (j.harq_en) {
      if (p.live && p.ndi != j.ndi) release_chain(j.queue, j.proc, users_of(j.queue, j.proc));
      if (p.live && (p.bg != j.bg || p.zc != j.zc || p.ncb != j.ncb)) {
        expect_geom = true;
      } else if (j.cb < p.stored) {
        expect_act = kActCombine;
      } else if (j.cb == p.stored) {
        // The quota is the one driven in the decision cycle, which lies P + 3 cycles before the
        // response of an APPEND and 1 cycle before any other.
        uint64_t decision = cycle_ - (act == kActAppend ? uint64_t(j.pages) + 3 : 1);
        int quota = quota_at(j.queue, decision);
        int before = quota_at(j.queue, decision - 1);
        long low = 0, high = 0;
        count_bounds(j.queue, j.req_cycle, low, high);
        append_allowed = low + j.pages <= quota;
        none_allowed = high + j.pages > quota || j.min_free < j.pages;
        if (append_allowed && high + j.pages > quota && j.min_free >= j.pages) ++either_actions_;
        expect_act = act == kActAppend && append_allowed ? kActAppend : (none_allowed ? kActNone : kActAppend);
        what = act == kActAppend ? "append beyond the quota or pool of its decision cycle"
                                 : "refusal within the quota and pool of its decision cycle";
        // outcomes that the quota of the cycle before would have reversed
        if (j.min_free >= j.pages && act == expect_act) {
          if (act == kActNone && low + j.pages > quota && high + j.pages <= before) ++lowered_refusals_;
          if (act == kActAppend && high + j.pages <= quota && low + j.pages > before) ++raised_appends_;
        }
      }
    }
    stats.expect(geom == expect_geom, "geometry error", cycle_, geom, expect_geom);
    stats.expect(act == expect_act, what, cycle_, act, expect_act);
    if (expect_act == kActCombine) {
      uint32_t mask = block_mask(p.chain, j.cb);
      expect_cols = stored_cols(mask, p.ncb, p.zc);
      // A job sets its flags in its completion, so each job whose completion has not appeared
      // may or may not have set them yet.
      uint32_t settled = 0;
      std::vector<uint32_t> unsettled;
      for (const auto& o : jobs_) {
        if (o.queue != j.queue || o.proc != j.proc || o.chain != p.chain || o.cb != j.cb || !o.flags_applied) continue;
        uint32_t slots = 0;
        for (int s : o.wb_slots) slots |= 1u << s;
        if (o.done) {
          settled |= slots;
        } else {
          unsettled.push_back(slots);
        }
      }
      bool cols_ok = false;
      for (uint32_t subset = 0; subset < (1u << unsettled.size()) && !cols_ok; ++subset) {
        uint32_t seen = settled;
        for (std::size_t k = 0; k < unsettled.size(); ++k)
          if ((subset >> k) & 1u) seen |= unsettled[k];
        cols_ok = cols == stored_cols(seen, p.ncb, p.zc);
      }
      stats.expect(cols_ok, "stored columns", cycle_, cols, expect_cols);
    } else {
      stats.expect(cols == 0, "stored columns without combine", cycle_, cols);
    }
    if (act == kActNone && expect_act == kActNone && j.harq_en && !expect_geom && j.cb == p.stored) ++refusals_;

    j.act = act;
    j.geom = geom;
    if (geom) return;
    if (j.harq_en) {
      if (!p.live && act == kActAppend) {
        p = Proc{};
        p.live = true;
        p.ndi = j.ndi;
        p.bg = j.bg;
        p.zc = j.zc;
        p.ncb = j.ncb;
        p.pages = j.pages;
        p.chain = chain_counter_++;
      }
      p.ndi = j.ndi;
      p.last_jid = (j.queue << 5) | j.slot;
      if (act == kActAppend) {
        ++p.stored;
        held_[j.queue] += j.pages;
        ++appends_;
        for (int s = 0; s < kMaxCbPages; ++s) written_.erase({p.chain, j.cb, s});
      }
      if (act == kActCombine) ++combines_;
    }
    j.chain = p.live ? p.chain : -1;
    // reserved after an error was seen but before that job completed
    int hold = drivers_[j.queue][j.proc].hold_job;
    if (hold >= 0 && !jobs_[hold].done && !jobs_[hold].stale_at_error && p.live) j.drop_expected = true;
    stats.expect(live_jid_.count((j.queue << 5) | j.slot) == 0, "jid unique in flight", cycle_);
    live_jid_[(j.queue << 5) | j.slot] = j.id;
    pf_order_.push_back(j.id);
    wb_order_.push_back(j.id);
    if (j.ahead_error) mark_error(j.id);
  }

  void on_header() {
    stats.expect(!pf_order_.empty(), "header for a dispatched job", cycle_);
    if (pf_order_.empty()) return;
    Job& j = jobs_[pf_order_.front()];
    pf_order_.pop_front();
    int jid = static_cast<int>(get_bits(top_->pf_hdr_o, 10, 9));
    uint32_t mask = static_cast<uint32_t>(get_bits(top_->pf_hdr_o, 0, 10));
    stats.expect(jid == ((j.queue << 5) | j.slot), "header in dispatch order", cycle_, jid);
    uint32_t expect = j.act == kActCombine ? block_mask(j.chain, j.cb) : 0;
    bool ok = mask == expect || (j.drop_expected && mask == 0);
    stats.expect(ok, "written mask", cycle_, mask, expect);
    if (j.expect_mask >= 0) stats.expect(mask == uint32_t(j.expect_mask), "directed written mask", cycle_, mask, j.expect_mask);
    j.hdr_seen = true;
    last_hdr_job_ = j.id;
    for (int s = 0; s < kMaxCbPages; ++s) {
      if (!((mask >> s) & 1)) continue;
      j.pf_slots.push_back(s);
      auto it = contents_.find({j.chain, j.cb, s});
      for (int w = 0; w < kPageWords; ++w) j.pf_expect.push_back(it != contents_.end() ? it->second[w] : Word{});
      if (!ahead_) read_expect_.push_back({j.id, s});
    }
    if (j.pf_expect.empty()) {
      j.pf_done = true;
    } else {
      pf_data_.push_back(j.id);
    }
  }

  void on_data() {
    stats.expect(!pf_data_.empty(), "prefetch data expected", cycle_);
    if (pf_data_.empty()) return;
    Job& j = jobs_[pf_data_.front()];
    Word got = get_word(top_->pf_data_o, 0);
    // a failed read delivers zeros, and the four bits above the 42 soft values are never passed on
    // the prefetch path passes the back end's read word through in the same cycle
    // a word that failed ahead of dispatch was stored as zero in the buffer
    const bool read_error = !ahead_ && top_->hm_rd_data_valid_i && (top_->hm_rd_data_i[0] & 1u);
    const int slot = j.pf_slots[j.pf_index / kPageWords];
    const int word = j.pf_index % kPageWords;
    auto zero = j.zero_words.find(slot);
    const bool zeroed = zero != j.zero_words.end() && word >= zero->second.first && word <= zero->second.second;
    Word want = read_error || zeroed ? Word{} : j.pf_expect.front();
    want[7] &= 0x0fffffffu;
    stats.expect(got == want, "prefetch data", cycle_, got[0], want[0]);
    if (j.expect_source >= 0 && !read_error && !zeroed) stats.expect(int(got[0]) == j.expect_source, "prefetch from its own code block", cycle_, got[0]);
    if (++j.pf_index == kPageWords) j.first_page_sent = cycle_;
    j.pf_expect.pop_front();
    if (j.pf_expect.empty()) {
      j.pf_done = true;
      pf_data_.pop_front();
    }
  }

  void on_read_request() {
    uint32_t addr = static_cast<uint32_t>(get_bits(top_->hm_rd_req_o, 7, 19));
    int words = static_cast<int>(get_bits(top_->hm_rd_req_o, 0, 7));
    stats.expect(words == kPageWords && addr % kPageWords == 0, "whole page read", cycle_, addr, words);
    read_log_.push_back({cycle_, addr / kPageWords});
    // reads ahead of dispatch cannot be told from the others here; their data is checked when
    // the prefetch reaches the front end
    if (ahead_) {
      stats.expect(addr / kPageWords < uint32_t(kPages), "read inside the page pool", cycle_, addr);
      int latency = knobs_.fixed_latency ? knobs_.latency : pick(1, knobs_.latency);
      ReadOp r{-1, 0, addr, cycle_ + uint64_t(latency)};
      auto plan = planned_errors_.find(addr / kPageWords);
      if (plan != planned_errors_.end()) {
        const PlannedError& e = plan->second;
        r.job = e.job;
        r.slot = e.slot;
        r.error_first = e.first;
        r.error_last = e.last;
        r.due += uint64_t(e.delay);
        jobs_[e.job].zero_words[e.slot] = {e.first, e.last};
        planned_errors_.erase(plan);
      }
      reads_.push_back(r);
      return;
    }
    stats.expect(!read_expect_.empty(), "read for a written page", cycle_);
    if (read_expect_.empty()) return;
    auto [id, slot] = read_expect_.front();
    read_expect_.pop_front();
    const Job& j = jobs_[id];
    PageKey key{j.queue, j.proc, j.chain, j.cb, slot};
    auto it = page_of_.find(key);
    if (it == page_of_.end()) it = retired_.find(key);
    bool found = it != page_of_.end() && it != retired_.end();
    stats.expect(found && it->second == addr / kPageWords, "read from the page of its code block", cycle_,
                 addr / kPageWords, found ? long(it->second) : -1);
    ReadOp r{id, slot, addr, cycle_ + uint64_t(pick(1, knobs_.latency))};
    if (chance(knobs_.p_rd_error)) r.error_first = r.error_last = pick(0, kPageWords - 1);
    reads_.push_back(r);
  }

  void on_write() {
    uint32_t addr = static_cast<uint32_t>(get_bits(top_->hm_wr_o, 257, 19));
    bool last = get_bits(top_->hm_wr_o, 0, 1);
    Word data = get_word(top_->hm_wr_o, 1);
    int id = static_cast<int>(data[0]);
    int slot = static_cast<int>(data[1] >> 8);
    int word = static_cast<int>(data[1] & 0xff);
    bool known = id >= 0 && id < static_cast<int>(jobs_.size());
    stats.expect(known, "write carries a known job", cycle_, id);
    if (!known) return;
    Job& j = jobs_[id];
    uint32_t page = addr / kPageWords;
    stats.expect(int(addr % kPageWords) == word && last == (word == kPageWords - 1), "write word order", cycle_, addr, word);
    stats.expect(page < uint32_t(kPages), "write inside the page pool", cycle_, page);
    auto sent = j.sent.find(slot);
    stats.expect(sent != j.sent.end() && sent->second[word] == data, "written data was sent", cycle_, id, slot);
    stats.expect(j.act != kActNone && j.chain >= 0, "write only for a storing job", cycle_, id);
    PageKey key{j.queue, j.proc, j.chain, j.cb, slot};
    auto owner = owner_of_.find(page);
    bool stale_chain = !(procs_[j.queue][j.proc].live && procs_[j.queue][j.proc].chain == j.chain);
    if (!stale_chain) {
      stats.expect(owner == owner_of_.end() || owner->second == key, "page in two chains", cycle_, page);
      auto mapped = page_of_.find(key);
      stats.expect(mapped == page_of_.end() || mapped->second == page, "code block page moved", cycle_, page);
      owner_of_[page] = key;
      page_of_[key] = page;
    } else {
      auto mapped = retired_.find(key);
      stats.expect(mapped == retired_.end() || mapped->second == page, "code block page moved", cycle_, page);
      retired_[key] = page;
    }
    mem_[addr] = data;
    if (last) {
      ++j.pages_written;
      ++j.acks_pending;
      acks_.push_back(AckOp{id, std::max<uint64_t>(cycle_ + uint64_t(pick(1, knobs_.latency)),
                                                   acks_.empty() ? 0 : acks_.back().due),
                            chance(knobs_.p_wr_error)});
    }
  }

  void apply_flags(Job& j) {
    if (j.flags_applied || j.error || j.drop_expected || !j.wb_done || j.acks_pending != 0) return;
    if (j.acks_done != j.pages_sent || j.pages_sent == 0) return;
    j.flags_applied = true;
    for (int s : j.wb_slots) written_.insert({j.chain, j.cb, s});
  }

  void on_done() {
    int jid = static_cast<int>(get_bits(top_->done_o, 2, 9));
    bool error = get_bits(top_->done_o, 1, 1);
    bool stored = get_bits(top_->done_o, 0, 1);
    auto it = live_jid_.find(jid);
    stats.expect(it != live_jid_.end(), "done for a job in flight", cycle_, jid);
    if (it == live_jid_.end()) return;
    Job& j = jobs_[it->second];
    live_jid_.erase(it);
    stats.expect(!j.done, "one done per job", cycle_, j.id);
    stats.expect(j.wb_done && j.pf_done && j.acks_pending == 0, "done after every acknowledgement", cycle_, j.id);
    bool writes = j.act != kActNone && j.pages_sent > 0;
    bool exact = !j.error && !j.drop_expected;
    if (exact) stats.expect(j.pages_written == (writes ? j.pages_sent : 0), "pages written", cycle_, j.pages_written, j.pages_sent);
    stats.expect(error == j.error, "done error", cycle_, error, j.error);
    bool expect_stored = writes && !j.error && !j.drop_expected;
    stats.expect(stored == expect_stored, "done stored", cycle_, stored, expect_stored);
    j.done_error = error;
    j.done_stored = stored;
    j.done = true;
    ++jobs_done_;
    settle_lag(j.id);
    if (j.error) {
      Proc& p = procs_[j.queue][j.proc];
      // every job still in flight on the failed job's chain is dropped, older ones included
      bool stale = !(p.live && p.chain == j.chain);
      for (const auto& [jid, other] : live_jid_) {
        Job& b = jobs_[other];
        if (b.queue != j.queue || b.proc != j.proc) continue;
        if (!(p.live && p.chain == b.chain) == stale) b.drop_expected = true;
      }
      if (!stale) release_chain(j.queue, j.proc, users_of(j.queue, j.proc));
    }
  }

  void on_tb() {
    tb_presenting_ = false;
    int t = tb_queue_.front();
    tb_queue_.pop_front();
    Tx& tx = txs_[t];
    tx.tb_sent = true;
    tx.tb_taken = cycle_;
    Proc& p = procs_[tx.queue][tx.proc];
    int jid = (tx.queue << 5) | tx.last_slot;
    if (tx.crc_ok && p.live && p.last_jid == jid) release_chain(tx.queue, tx.proc, users_of(tx.queue, tx.proc));
    Driver& d = drivers_[tx.queue][tx.proc];
    bool newest = true;
    for (std::size_t k = t + 1; k < txs_.size(); ++k)
      if (txs_[k].queue == tx.queue && txs_[k].proc == tx.proc) newest = false;
    if (newest) d.busy = false;
  }

  // A parked chain must be joined by the cycle after its last job's completion appears, so the
  // slots in use never exceed the model's chains that may still be parked.
  void check_parked() {
    uint64_t parked = __builtin_popcount(parked_slots());
    most_parked_ = std::max(most_parked_, parked);
    long bound = parked_bound();
    stats.expect(long(parked) <= bound, "parked chain joined after its last completion", cycle_, long(parked), bound);
  }

  void step() {
    check_parked();
    drive_stimulus();
    cycle_drive();
    top_->clk_i = 0;
    top_->eval();
    cycle_observe();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto top = std::make_unique<Vgdr_harq_mgr>();
  unsigned long long seed = 0x5eed + kPages;
  bool quota_change = false;
  for (int i = 1; i < argc; ++i) {
    std::sscanf(argv[i], "+seed=%llu", &seed);
    if (std::strcmp(argv[i], "+quota_change") == 0) quota_change = true;
  }
  Bench bench(top.get(), seed);
  // the quota field is 13 bits wide, so 8,191 pages is the largest quota
  for (int q = 0; q < kQueues; ++q) bench.set_quota(q, std::min(kPages, 8191));
  bench.set_quota(1, 24);
  bench.set_quota(2, 12);

  Knobs calm;
  calm.latency = 30;
  Knobs errors = calm;
  errors.p_rd_error = 0.03;
  errors.p_wr_error = 0.03;
  Knobs slow = calm;
  slow.latency = 400;
  slow.p_done = 0.6;
  slow.p_hdr = 0.3;
  slow.p_data = 0.5;
  slow.p_wr = 0.4;

  bench.reset(5);

  // Queues 1 to 3 get new quotas at random times, and in every cycle of stretches, while their
  // appends run. Queue 0 keeps the whole pool.
  if (quota_change) {
    bench.churn_quotas(0xe);
    bench.run(400000, calm);
    bench.run(200000, errors);
    bench.churn_quotas(0);
    bench.flush_all();
    std::printf("harq_mgr %d pages: %llu jobs done, %llu quota writes, %llu appends, %llu combines, %llu refused\n",
                kPages, (unsigned long long)bench.jobs_done(), (unsigned long long)bench.quota_writes(),
                (unsigned long long)bench.appends(), (unsigned long long)bench.combines(),
                (unsigned long long)bench.refusals());
    std::printf("harq_mgr %d pages: %llu refusals and %llu appends that the quota of the cycle before the decision "
                "would have reversed\n",
                kPages, (unsigned long long)bench.lowered_refusals(), (unsigned long long)bench.raised_appends());
    bool enough = bench.appends() > 100 && bench.refusals() > 10 && bench.lowered_refusals() > 10 &&
                  bench.raised_appends() > 10;
    bench.stats.expect(enough, "quota writes turned decisions both ways", bench.cycle());
    std::printf("unit-harq_mgr-quota_change: %llu checks, %llu mismatches, seed %llu\n",
                (unsigned long long)bench.stats.checks, (unsigned long long)bench.stats.mismatches, seed);
    top->final();
    gdr_write_coverage(top->contextp());
    return (bench.stats.mismatches == 0 && bench.stats.checks > 0) ? 0 : 1;
  }

  // random traffic with quotas tight on queues 1 and 2
  bench.run(60000, calm);
  bench.flush_all();

  // soft bits stored on pages another queue used before: rv0, rv3, rv2 on one code block
  {
    bench.stop_drivers();
    int ncb = 66 * 384;
    int rv0 = bench.post_tx(5, 0, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false);
    bench.wait_tx(rv0, 20000);
    int rv3 = bench.post_tx(5, 0, 1, 384, ncb, {{8, 9}}, {}, false);
    bench.wait_tx(rv3, 20000);
    int rv2 = bench.post_tx(5, 0, 1, 384, ncb, {{2, 3, 4, 5}}, {}, true);
    bench.job(bench.tx(rv2).jobs[0]).expect_mask = 0x30f;
    bench.wait_tx(rv2, 20000);
    bench.stats.expect(bench.job(bench.tx(rv0).jobs[0]).act == kActAppend, "rv0 appends", bench.cycle());
    bench.stats.expect(bench.job(bench.tx(rv3).jobs[0]).act == kActCombine, "rv3 combines", bench.cycle());
    bench.stats.expect(bench.job(bench.tx(rv2).jobs[0]).act == kActCombine, "rv2 combines", bench.cycle());
  }

  // a skipped code block in a retransmission: block 2 combines with its own pages
  {
    int ncb = 2 * kPageLlrs;
    int first = bench.post_tx(6, 1, 1, 384, ncb, {{0, 1}, {0, 1}, {0, 1}}, {}, false);
    bench.wait_tx(first, 20000);
    int source = bench.tx(first).jobs[2];
    int retx = bench.post_tx(6, 1, 1, 384, ncb, {{0, 1}, {0, 1}, {0, 1}}, {false, true, false}, true);
    bench.job(bench.tx(retx).jobs[2]).expect_mask = 0x3;
    bench.job(bench.tx(retx).jobs[2]).expect_source = source;
    bench.wait_tx(retx, 20000);
    // a new data indicator after the pass appends again from block 0
    int fresh = bench.post_tx(6, 1, 0, 384, ncb, {{0}}, {}, true);
    bench.wait_tx(fresh, 20000);
    bench.stats.expect(bench.job(bench.tx(fresh).jobs[0]).act == kActAppend, "new data appends", bench.cycle());
  }
  bench.flush_all();

  // error responses on reads and writes
  bench.run(60000, errors);
  bench.flush_all();

  // long storage latency and backpressure everywhere
  bench.run(60000, slow);

  // reset in mid traffic, then traffic from the first cycle after it
  bench.reset_in_traffic();
  bench.run(30000, calm);
  bench.flush_all();

  // a chain detached while the previous chain of its process is still parked takes a slot of its
  // own, and the pages of both return to the free list once each, so the four-page block
  // allocated after them gets four distinct pages
  {
    bench.reset(5);
    bench.stop_drivers();
    int ncb = 2 * kPageLlrs;
    int first = bench.post_tx(7, 2, 0, 384, ncb, {{0, 1}}, {}, false);
    bench.hold_write_back(bench.tx(first).jobs[0]);
    int second = bench.post_tx(7, 2, 1, 384, ncb, {{0, 1}}, {}, false);
    int third = bench.post_tx(7, 2, 0, 384, ncb, {{0, 1}}, {}, false);
    bench.wait_reserved(bench.tx(third).jobs[0], 20000);
    bench.release_write_back();
    for (int t : {first, second, third}) {
      bench.wait_tx(t, 20000);
      bench.stats.expect(bench.job(bench.tx(t).jobs[0]).act == kActAppend, "parked chains append", bench.cycle(), t);
    }
    int reuse = bench.post_tx(8, 3, 0, 384, 4 * kPageLlrs, {{0, 1, 2, 3}}, {}, false);
    bench.wait_tx(reuse, 20000);
    int id = bench.tx(reuse).jobs[0];
    bench.stats.expect(bench.job(id).act == kActAppend, "reuse appends", bench.cycle());
    std::set<uint32_t> pages = bench.block_pages(id);
    bench.stats.expect(pages.size() == 4, "four distinct pages after the merged free", bench.cycle(),
                       static_cast<long>(pages.size()));
  }
  bench.flush_all();

  // Flood and flush. Queue 15 holds a long chain on each of its 16 processes, with a quota of
  // exactly those pages, and queue 5 a two-page chain on processes 1 to 6. Queue 15 is flushed,
  // and two rounds of new data on queue 5 follow with the first write-back held, so the first
  // round joins chains with no job in flight and the second parks six. The write-back of queue
  // 15's new block is held too, because its completion and end would otherwise be served ahead
  // of a waiting reservation and lengthen it beyond the bound. Queues 15 and 5
  // carry no jobs reported ahead of dispatch later, whose ring order starts from reset.
  {
    bench.stop_drivers();
    Knobs directed = calm;
    directed.random_traffic = false;
    bench.run(0, directed);
    const int chain_pages = kPages >= 8192 ? 400 : (kPages >= 1024 ? 50 : 2);
    const int cb_pages = std::min(chain_pages, kMaxCbPages);
    const int cbs = chain_pages / cb_pages;
    const int small = 2 * kPageLlrs;
    // an APPEND of two pages that detaches a chain, see Operation order
    const uint64_t bound = 2 + 7;
    bench.set_quota(15, kProcs * chain_pages);
    std::vector<int> long_txs;
    for (int proc = 0; proc < kProcs; ++proc)
      long_txs.push_back(bench.post_tx(15, proc, 1, 384, cb_pages * kPageLlrs,
                                       std::vector<std::vector<int>>(cbs), {}, false));
    std::vector<int> old_txs;
    for (int proc = 1; proc <= 6; ++proc) old_txs.push_back(bench.post_tx(5, proc, 0, 384, small, {{0, 1}}, {}, false));
    for (int t : long_txs) bench.wait_tx(t, 400000);
    for (int t : old_txs) bench.wait_tx(t, 40000);
    bench.run(100, directed);
    bench.stats.expect(bench.used(15) == kProcs * chain_pages, "flooding queue at its quota", bench.cycle(),
                       bench.used(15));
    bench.hold_reservations(true);
    std::vector<int> rounds;
    for (int proc = 1; proc <= 6; ++proc) rounds.push_back(bench.post_tx(5, proc, 1, 384, small, {{0, 1}}, {}, false));
    for (int proc = 1; proc <= 6; ++proc) rounds.push_back(bench.post_tx(5, proc, 0, 384, small, {{0, 1}}, {}, false));
    int refill = bench.post_tx(15, 0, 0, 384, cb_pages * kPageLlrs, {{0}}, {}, false);
    bench.hold_write_back(bench.tx(rounds[0]).jobs[0]);
    bench.hold_write_back(bench.tx(refill).jobs[0]);
    bench.flush_queue(15);
    bench.run(3 * kProcs + 1, directed);
    bench.stats.expect(long(bench.free_pages()) == kPages - 6 * 2, "flushed chains free in three cycles each",
                       bench.cycle(), long(bench.free_pages()));
    bench.hold_reservations(false);
    for (int t : rounds) bench.wait_reserved(bench.tx(t).jobs[0], 2000);
    bench.wait_reserved(bench.tx(refill).jobs[0], 2000);
    uint64_t longest = 0;
    for (int t : rounds) {
      const Job& j = bench.job(bench.tx(t).jobs[0]);
      uint64_t latency = j.rsp_cycle - j.req_cycle;
      longest = std::max(longest, latency);
      bench.stats.expect(latency <= bound, "new-data reservation after a flood", j.rsp_cycle, long(latency),
                         long(bound));
      bench.stats.expect(j.act == kActAppend, "new data after a flood appends", j.rsp_cycle, t);
    }
    bench.stats.expect(bench.job(bench.tx(refill).jobs[0]).act == kActAppend,
                       "flushed queue appends again at its quota", bench.cycle());
    bench.stats.expect(__builtin_popcount(bench.parked_slots()) == 6, "second round parked", bench.cycle(),
                       __builtin_popcount(bench.parked_slots()));
    bench.release_write_back();
    for (int t : rounds) bench.wait_tx(t, 40000);
    bench.wait_tx(refill, 40000);
    bench.run(10, directed);
    std::printf("harq_mgr %d pages: %d pages flushed and free at once, 12 new-data reservations answered in at most "
                "%llu cycles, %llu chains parked at most\n",
                kPages, kProcs * chain_pages, (unsigned long long)longest,
                (unsigned long long)bench.most_parked());
    bench.check_counts("queue count after a flood and flush");
  }
  bench.flush_all();

  // A transport block of two 10-page blocks ends with its CRC passed on queue 8, whose quota is
  // 20 pages, and new data on another process of the queue follows at once. The chain is joined
  // by the end itself, so both new blocks get APPEND.
  {
    Knobs directed = calm;
    directed.random_traffic = false;
    bench.run(0, directed);
    const int ncb = 66 * 384;
    bench.set_quota(8, 20);
    int first = bench.post_tx(8, 0, 1, 384, ncb, {{0}, {0}}, {}, true);
    bench.wait_tx(first, 40000);
    int next = bench.post_tx(8, 1, 1, 384, ncb, {{0}, {0}}, {}, false);
    bench.wait_tx(next, 40000);
    for (int id : bench.tx(next).jobs)
      bench.stats.expect(bench.job(id).act == kActAppend, "append after a freed chain within the quota", bench.cycle(), id);
    bench.check_counts("queue count after a freed chain");
    bench.set_quota(8, std::min(kPages, 8191));
  }
  bench.flush_all();

  // Every page of the 64-page pool is in a chain, and the free list is empty or holds one page,
  // when new data on process 0 of queue 6 detaches its 20-page chain. The chain is joined before
  // the decision, so both blocks of the new transport block get APPEND within the quota of 20.
  if (kPages == 64) {
    Knobs directed = calm;
    directed.random_traffic = false;
    bench.run(0, directed);
    const int ten = 66 * 384;
    bench.set_quota(6, 20);
    for (int list_pages = 0; list_pages <= 1; ++list_pages) {
      std::vector<int> fill;
      fill.push_back(bench.post_tx(6, 0, 1, 384, ten, {{0}, {0}}, {}, false));
      for (int proc = 0; proc < 4; ++proc) fill.push_back(bench.post_tx(7, proc, 1, 384, ten, {{0}}, {}, false));
      fill.push_back(bench.post_tx(7, 4, 1, 384, 3 * kPageLlrs, {{0}}, {}, false));
      fill.push_back(bench.post_tx(7, 5, 1, 384, kPageLlrs, {{0}}, {}, list_pages == 1));
      for (int t : fill) bench.wait_tx(t, 40000);
      bench.run(20, directed);
      bench.stats.expect(long(bench.free_pages()) == list_pages, "pool used up before the join", bench.cycle(),
                         long(bench.free_pages()), list_pages);
      int fresh = bench.post_tx(6, 0, 0, 384, ten, {{0}, {0}}, {}, false);
      bench.wait_tx(fresh, 40000);
      for (int id : bench.tx(fresh).jobs)
        bench.stats.expect(bench.job(id).act == kActAppend, "append from a chain joined at the end of the pool",
                           bench.cycle(), id, list_pages);
      bench.check_counts("queue count after a join at the end of the pool");
      bench.flush_queue(6);
      bench.flush_queue(7);
      bench.run(100, directed);
      bench.check_counts("queue count after the pool case");
    }
    bench.set_quota(6, std::min(kPages, 8191));
  }
  bench.flush_all();

  // A transport-block end with its CRC passed arrives while a retransmission of block 0 of the same
  // process waits behind six completions. Both are then pending, and the end is served first, so
  // the retransmission finds the process empty and appends. Served in arrival order, it would
  // combine.
  {
    Knobs directed = calm;
    directed.random_traffic = false;
    directed.p_tb = 1.0;
    bench.run(0, directed);
    const int small = 2 * kPageLlrs;
    const int eight = 8 * kPageLlrs;
    bench.hold_tb(true);
    int block = bench.post_tx(8, 0, 1, 384, small, {{0, 1}}, {}, true);
    bench.stats.expect(bench.wait_job(bench.tx(block).jobs[0], 20000), "first transmission done", bench.cycle());

    // six completions of 8-page blocks, each P + 4 cycles of table time, held at their acknowledgement
    bench.hold_acks(true);
    std::vector<int> busy;
    for (int proc = 1; proc <= 6; ++proc) busy.push_back(bench.post_tx(7, proc, 1, 384, eight, {{0}}, {}, false));
    auto written = [&] {
      for (int t : busy)
        if (bench.job(bench.tx(t).jobs[0]).acks_pending != 1) return false;
      return true;
    };
    for (int i = 0; i < 20000 && !written(); ++i) bench.run(1, directed);
    bench.stats.expect(written(), "page writes awaiting acknowledgement", bench.cycle());
    bench.hold_reservations(true);
    int retx = bench.post_tx(8, 0, 1, 384, small, {{0, 1}}, {}, false);
    const int retx_job = bench.tx(retx).jobs[0];

    // reservation presented behind the completions, the end after it
    const uint64_t released = bench.cycle();
    bench.hold_acks(false);
    bench.run(6, directed);
    bench.hold_reservations(false);
    bench.run(10, directed);
    bench.hold_tb(false);
    bench.wait_reserved(retx_job, 2000);
    const Job& waiting = bench.job(retx_job);
    const Tx& end = bench.tx(block);
    bench.stats.expect(end.tb_presented > waiting.req_cycle && end.tb_presented < waiting.rsp_cycle,
                       "end presented while the reservation waits", bench.cycle(), long(end.tb_presented),
                       long(waiting.req_cycle));
    bench.stats.expect(waiting.act == kActAppend, "end served before a waiting reservation of its process",
                       bench.cycle(), waiting.act);
    std::printf("harq_mgr %d pages: acknowledgements released at 0, reservation presented at %llu, end at %llu, "
                "reservation answered at %llu with act %d\n",
                kPages, (unsigned long long)(waiting.req_cycle - released),
                (unsigned long long)(end.tb_presented - released), (unsigned long long)(waiting.rsp_cycle - released),
                waiting.act);
    bench.wait_tx(block, 20000);
    bench.wait_tx(retx, 20000);
    for (int t : busy) bench.wait_tx(t, 20000);
    bench.run(10, directed);
    bench.check_counts("queue count after an end beside a waiting reservation");
  }
  bench.flush_all();

  // the next jobs of each queue are reported as they enter the scheduler, so their soft bits are
  // read into the prefetch buffer ahead of dispatch; read errors stay off because a read ahead
  // cannot be attributed to its job here
  bench.set_ahead(true);
  bench.run(60000, calm);
  bench.flush_all();
  bench.run(60000, slow);
  bench.flush_all();
  {
    int ncb = 66 * 384;
    int rv0 = bench.post_tx(9, 4, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false);
    bench.wait_tx(rv0, 20000);
    int rv2 = bench.post_tx(9, 4, 1, 384, ncb, {{4, 5, 6}}, {}, false);
    bench.job(bench.tx(rv2).jobs[0]).expect_mask = 0xf;
    int rv3 = bench.post_tx(9, 4, 1, 384, ncb, {{7, 8}}, {}, true);
    bench.job(bench.tx(rv3).jobs[0]).expect_mask = 0x7f;
    bench.wait_tx(rv3, 40000);
  }
  bench.flush_all();

  // a block that waits for buffer pages is passed by a smaller one that fits: queue 10 holds 20
  // of the 24 buffer pages for two jobs not yet reserved, queue 11 needs 10 more, and the 2 pages
  // of queue 12 must still be read ahead; every job then completes once reservations resume
  {
    Knobs directed = calm;
    directed.random_traffic = false;
    bench.run(0, directed);
    int ncb = 66 * 384;
    std::vector<int> ten = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9};
    int a0 = bench.post_tx(10, 0, 1, 384, ncb, {ten, ten}, {}, false);
    int b0 = bench.post_tx(11, 0, 1, 384, ncb, {ten}, {}, false);
    int c0 = bench.post_tx(12, 0, 1, 384, 2 * kPageLlrs, {{0, 1}}, {}, false);
    for (int t : {a0, b0, c0}) bench.wait_tx(t, 40000);
    bench.run(200, directed);
    bench.hold_reservations(true);
    uint64_t hits = bench.ahead_hits();
    int a1 = bench.post_tx(10, 0, 1, 384, ncb, {ten, ten}, {}, false);
    bench.stats.expect(bench.wait_ahead_pages(20, 3000), "two large blocks read ahead", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    int b1 = bench.post_tx(11, 0, 1, 384, ncb, {ten}, {}, false);
    bench.run(500, directed);
    bench.stats.expect(bench.ahead_pages() == 20, "a block larger than the free pages waits", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    int c1 = bench.post_tx(12, 0, 1, 384, 2 * kPageLlrs, {{0, 1}}, {}, false);
    bench.stats.expect(bench.wait_ahead_pages(22, 1000), "a smaller block passes the waiting one", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    bench.hold_reservations(false);
    for (int t : {a1, b1, c1}) bench.wait_tx(t, 40000);
    bench.stats.expect(bench.ahead_hits() >= hits + 3, "read-ahead blocks served from the buffer", bench.cycle(),
                       static_cast<long>(bench.ahead_hits() - hits));
  }
  bench.flush_all();

  // A job whose entry is set aside in step 3 reads the card memory, even when it is reserved while
  // another entry issues its reads. Queue 10 holds 20 of the 24 buffer pages for two jobs not yet
  // reserved, so the 10-page block of queue 11 is set aside, and the 2-page block of queue 12
  // picked after it takes its pages and stalls on its second read because the back end takes no
  // request. Only queue 11 is then reserved.
  {
    Knobs directed = calm;
    directed.random_traffic = false;
    Knobs stalled = directed;
    stalled.p_rd_req = 0.0;
    bench.run(0, directed);
    int ncb = 66 * 384;
    std::vector<int> ten = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9};
    int a0 = bench.post_tx(10, 5, 1, 384, ncb, {ten, ten}, {}, false);
    int b0 = bench.post_tx(11, 5, 1, 384, ncb, {ten}, {}, false);
    int c0 = bench.post_tx(12, 5, 1, 384, 2 * kPageLlrs, {{0, 1}}, {}, false);
    for (int t : {a0, b0, c0}) bench.wait_tx(t, 40000);
    bench.run(200, directed);
    bench.hold_reservations(true);
    int a1 = bench.post_tx(10, 5, 1, 384, ncb, {ten, ten}, {}, false);
    bench.stats.expect(bench.wait_ahead_pages(20, 3000), "two large blocks read ahead", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    int b1 = bench.post_tx(11, 5, 1, 384, ncb, {ten}, {}, false);
    int set_aside = bench.tx(b1).jobs[0];
    bench.job(set_aside).expect_mask = 0x3ff;
    bench.run(500, directed);
    bench.stats.expect(bench.ahead_pages() == 20, "a block larger than the free pages is set aside", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));

    // next entry issuing
    bench.run(0, stalled);
    int c1 = bench.post_tx(12, 5, 1, 384, 2 * kPageLlrs, {{0, 1}}, {}, false);
    std::set<uint32_t> c_pages = bench.block_pages(bench.tx(c0).jobs[0]);
    auto issuing = [&] {
      long page = bench.waiting_read_page();
      return bench.ahead_pages() == 21 && page >= 0 && c_pages.count(uint32_t(page)) != 0;
    };
    for (int i = 0; i < 1000 && !issuing(); ++i) bench.run(1, stalled);
    bench.stats.expect(issuing(), "entry picked after the set-aside one issues its reads", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()), bench.waiting_read_page());
    bench.stats.expect(bench.staged_entry_written(set_aside) == 0x3ff, "set-aside entry keeps its lookup",
                       bench.cycle(), bench.staged_entry_written(set_aside));

    // reservation of the set-aside job
    uint64_t hits[3] = {bench.ahead_hits(10), bench.ahead_hits(11), bench.ahead_hits(12)};
    bench.reserve_only(11);
    bench.hold_reservations(false);
    bench.wait_reserved(set_aside, 2000);
    bench.stats.expect(bench.job(set_aside).act == kActCombine, "set-aside job combines", bench.cycle());
    bench.stats.expect(issuing(), "set-aside job reserved while another entry issues", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()), bench.waiting_read_page());

    bench.reserve_only(-1);
    bench.run(0, directed);
    for (int t : {a1, b1, c1}) bench.wait_tx(t, 40000);
    bench.stats.expect(bench.ahead_hits(11) == hits[1], "set-aside job reads the card memory", bench.cycle(),
                       static_cast<long>(bench.ahead_hits(11) - hits[1]));
    bench.stats.expect(bench.ahead_hits(10) == hits[0] + 2 && bench.ahead_hits(12) == hits[2] + 1,
                       "entries with their pages served from the buffer", bench.cycle(),
                       static_cast<long>(bench.ahead_hits(10) - hits[0]),
                       static_cast<long>(bench.ahead_hits(12) - hits[2]));
  }
  bench.flush_all();

  // a bound entry whose job is dropped by a queue flush while its reads are in flight keeps its
  // pages until the last word returns, so the entry read next takes other pages and its data is
  // intact; the buffer is empty once the reads are back
  {
    Knobs far = calm;
    far.random_traffic = false;
    far.latency = 400;
    far.fixed_latency = true;
    bench.run(0, far);
    int ncb = 4 * kPageLlrs;
    int j0 = bench.post_tx(13, 0, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false);
    int k0 = bench.post_tx(14, 0, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false);
    for (int t : {j0, k0}) bench.wait_tx(t, 40000);
    bench.run(200, far);
    bench.hold_reservations(true);
    int j1 = bench.post_tx(13, 0, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false);
    int dropped = bench.tx(j1).jobs[0];
    bench.stats.expect(bench.wait_ahead_pages(4, 1000), "dropped job read ahead", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    bench.hold_reservations(false);
    bench.wait_reserved(dropped, 1000);
    bench.hold_reservations(true);
    bench.set_flush_active(13, true);
    bench.job(dropped).expect_mask = 0;
    bench.stats.expect(bench.wait_header(dropped, 1000), "header of the dropped job", bench.cycle());
    bench.stats.expect(bench.ahead_pages() == 4, "pages held while their reads are in flight", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    uint64_t hits = bench.ahead_hits();
    int k1 = bench.post_tx(14, 0, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false);
    bench.stats.expect(bench.wait_ahead_pages(8, 1000), "next entry beside the dropped one", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    bench.stats.expect(bench.wait_ahead_pages(4, 2000), "dropped entry freed after its reads", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    bench.hold_reservations(false);
    for (int t : {j1, k1}) bench.wait_tx(t, 40000);
    bench.stats.expect(bench.ahead_hits() == hits + 1, "next entry served from the buffer", bench.cycle(),
                       static_cast<long>(bench.ahead_hits() - hits));
    bench.stats.expect(bench.wait_ahead_pages(0, 1000), "buffer empty after the flush", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    bench.set_flush_active(13, false);
  }
  bench.flush_all();

  // Picks go to the queue with the largest deficit less the estimates of its picked jobs, ties
  // round robin. Queues 9, 10 and 11 have deficits of 8,000, -500 and -2,800, every estimate is
  // 1,000, and each queue posts four retransmissions, of 1, 2 and 4 pages, while reservations are
  // held. Queue 9 is picked four times (8,000 down to 5,000) up to its limit of four entries, queue
  // 10 three times (-500, -1,500 and -2,500, each above -2,800) and queue 11 once (-2,800 above
  // -3,500), which fills the eight entries with 4 + 6 + 4 = 14 pages. Round-robin picks would read
  // three, three and two jobs (17 pages).
  {
    Knobs directed = calm;
    directed.random_traffic = false;
    bench.run(0, directed);
    bench.clear_deficits();
    const int sizes[3] = {1, 2, 4};
    std::vector<int> first;
    for (int k = 0; k < 3; ++k) {
      std::vector<int> slots;
      for (int s = 0; s < sizes[k]; ++s) slots.push_back(s);
      for (int proc = 1; proc <= 4; ++proc)
        first.push_back(bench.post_tx(9 + k, proc, 1, 384, sizes[k] * kPageLlrs, {slots}, {}, false));
    }
    for (int t : first) bench.wait_tx(t, 40000);
    bench.run(200, directed);
    bench.hold_reservations(true);
    bench.set_estimate(1000);
    bench.set_deficit(9, 8000);
    bench.set_deficit(10, -500);
    bench.set_deficit(11, -2800);
    bench.run(10, directed);
    uint64_t hits = bench.ahead_hits();
    std::vector<int> retx;
    for (int k = 0; k < 3; ++k) {
      std::vector<int> slots;
      for (int s = 0; s < sizes[k]; ++s) slots.push_back(s);
      for (int proc = 1; proc <= 4; ++proc)
        retx.push_back(bench.post_tx(9 + k, proc, 1, 384, sizes[k] * kPageLlrs, {slots}, {}, false));
    }
    bench.stats.expect(bench.wait_ahead_pages(14, 3000), "picks in deficit order read ahead", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    uint64_t most = 0;
    for (int i = 0; i < 2000; ++i) {
      bench.run(1, directed);
      most = std::max<uint64_t>(most, bench.ahead_pages());
    }
    bench.stats.expect(most == 14, "entries filled in deficit order", bench.cycle(), static_cast<long>(most));
    bench.stats.expect(bench.ahead_pending() == 0xe00, "every queue of the case reads ahead", bench.cycle(),
                       static_cast<long>(bench.ahead_pending()));
    bench.hold_reservations(false);
    for (int t : retx) bench.wait_tx(t, 40000);
    bench.stats.expect(bench.ahead_hits() >= hits + 8, "deficit-order read-ahead served from the buffer",
                       bench.cycle(), static_cast<long>(bench.ahead_hits() - hits));
    bench.clear_deficits();
    bench.set_estimate(0);
  }
  bench.flush_all();

  // An entry that waits for an earlier write-back of its block is set aside for the entries picked
  // after it. rv2 of queue 4 is reserved and its write-back withheld, so rv3 of the same block,
  // picked next, waits in step 1. Queue 12's four 4-page retransmissions, picked after it, must
  // still be read ahead into four entries (16 pages). Once the write-back and the reservations
  // resume, all four are served from the buffer.
  {
    Knobs directed = calm;
    directed.random_traffic = false;
    bench.run(0, directed);
    int ncb = 4 * kPageLlrs;
    int rv0 = bench.post_tx(4, 2, 1, 384, ncb, {{0, 1}}, {}, false);
    std::vector<int> first;
    for (int proc = 1; proc <= 4; ++proc)
      first.push_back(bench.post_tx(12, proc, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false));
    bench.wait_tx(rv0, 40000);
    for (int t : first) bench.wait_tx(t, 40000);
    bench.run(200, directed);
    int rv2 = bench.post_tx(4, 2, 1, 384, ncb, {{2}}, {}, false);
    int rv2_job = bench.tx(rv2).jobs[0];
    bench.job(rv2_job).expect_mask = 0x3;
    bench.hold_write_back(rv2_job);
    bench.wait_reserved(rv2_job, 2000);
    bench.hold_reservations(true);
    int rv3 = bench.post_tx(4, 2, 1, 384, ncb, {{3}}, {}, true);
    bench.job(bench.tx(rv3).jobs[0]).expect_mask = 0x7;
    uint64_t hits = bench.ahead_hits(12);
    std::vector<int> retx;
    for (int proc = 1; proc <= 4; ++proc)
      retx.push_back(bench.post_tx(12, proc, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false));
    uint64_t most = 0;
    for (int i = 0; i < 3000 && most < 16; ++i) {
      bench.run(1, directed);
      most = std::max<uint64_t>(most, bench.ahead_pages());
    }
    bench.stats.expect(most >= 16, "entries behind a write-back wait are read ahead", bench.cycle(),
                       static_cast<long>(most));
    bench.stats.expect(!bench.job(rv2_job).done, "write-back still withheld", bench.cycle());
    bench.release_write_back();
    bench.hold_reservations(false);
    bench.wait_tx(rv2, 40000);
    bench.wait_tx(rv3, 40000);
    for (int t : retx) bench.wait_tx(t, 40000);
    bench.stats.expect(bench.ahead_hits(12) >= hits + 4, "jobs behind a write-back wait served from the buffer",
                       bench.cycle(), static_cast<long>(bench.ahead_hits(12) - hits));
    std::printf("harq_mgr %d pages: %llu of 4 jobs behind a write-back wait served from the buffer\n", kPages,
                (unsigned long long)(bench.ahead_hits(12) - hits));
  }
  bench.flush_all();

  // A read error on the last page of a bound entry after its first page was sent. The entry stays
  // the source, so the job completes with its error flag and nothing written, its process is
  // dropped, and the two jobs behind it get their own soft bits from the buffer.
  {
    Knobs far = calm;
    far.random_traffic = false;
    far.latency = 400;
    far.fixed_latency = true;
    bench.run(0, far);
    const int ncb = 4 * kPageLlrs;
    std::vector<int> first;
    for (int proc = 1; proc <= 3; ++proc)
      first.push_back(bench.post_tx(14, proc, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false));
    for (int t : first) bench.wait_tx(t, 40000);
    bench.run(200, far);
    bench.hold_reservations(true);
    std::vector<int> retx;
    for (int proc = 1; proc <= 3; ++proc)
      retx.push_back(bench.post_tx(14, proc, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false));
    const int failed = bench.tx(retx[0]).jobs[0];
    for (int k = 0; k < 3; ++k) {
      Job& j = bench.job(bench.tx(retx[k]).jobs[0]);
      j.expect_mask = 0xf;
      if (k > 0) j.expect_source = bench.tx(first[k]).jobs[0];
    }
    // the second burst of page 3 fails, 200 cycles late
    bench.fail_next_read(failed, 3, 32, 63, 200);
    bench.stats.expect(bench.wait_ahead_pages(12, 2000), "three entries read ahead", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    uint64_t hits = bench.ahead_hits(14);
    bench.hold_reservations(false);
    for (int t : retx) bench.wait_tx(t, 40000);

    const Job& j = bench.job(failed);
    bench.stats.expect(j.first_page_sent != 0 && j.error_returned > j.first_page_sent,
                       "read error after the first page was sent", bench.cycle(), long(j.first_page_sent),
                       long(j.error_returned));
    bench.stats.expect(j.done_error == 1 && j.done_stored == 0, "failed read of a bound entry fails its job",
                       bench.cycle(), j.done_error, j.done_stored);
    bench.stats.expect(j.pages_written == 0, "no write-back after a failed read", bench.cycle(), j.pages_written);
    for (int k = 1; k < 3; ++k) {
      const Job& next = bench.job(bench.tx(retx[k]).jobs[0]);
      bench.stats.expect(next.pf_index == 4 * kPageWords && next.done_error == 0 && next.done_stored == 1,
                         "job behind a failed entry gets its own soft bits", bench.cycle(), k, next.pf_index);
    }
    bench.stats.expect(bench.ahead_hits(14) == hits + 3, "failed entry and the two behind it served from the buffer",
                       bench.cycle(), static_cast<long>(bench.ahead_hits(14) - hits));
    std::printf("harq_mgr %d pages: first page of the bound entry sent %llu cycles before its last page failed\n",
                kPages, (unsigned long long)(j.error_returned - j.first_page_sent));
    int again = bench.post_tx(14, 1, 1, 384, ncb, {{0}}, {}, false);
    bench.wait_tx(again, 40000);
    bench.stats.expect(bench.job(bench.tx(again).jobs[0]).act == kActAppend, "process dropped after a failed read",
                       bench.cycle());
  }
  bench.flush_all();

  // A read error ahead of dispatch, returned before the job is reserved. The entry is kept and
  // bound, so the job gets the failed words as zero from the buffer, completes with its error
  // flag and drops its process, and its pages are not read again.
  {
    Knobs directed = calm;
    directed.random_traffic = false;
    bench.run(0, directed);
    const int ncb = 4 * kPageLlrs;
    int rv0 = bench.post_tx(13, 2, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false);
    bench.wait_tx(rv0, 40000);
    bench.run(200, directed);
    const std::set<uint32_t> pages = bench.block_pages(bench.tx(rv0).jobs[0]);
    bench.hold_reservations(true);
    int retx = bench.post_tx(13, 2, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false);
    const int id = bench.tx(retx).jobs[0];
    bench.job(id).expect_mask = 0xf;
    bench.fail_next_read(id, 1, 0, 31, 0);
    bench.stats.expect(bench.wait_ahead_pages(4, 2000), "entry with a failed page read ahead", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    for (int i = 0; i < 2000 && !bench.reads_idle(); ++i) bench.run(1, directed);
    bench.run(50, directed);
    bench.stats.expect(bench.job(id).error_returned != 0 && !bench.job(id).reserved,
                       "read error returned before the reservation", bench.cycle());
    const uint64_t reserved_from = bench.cycle();
    uint64_t hits = bench.ahead_hits(13);
    bench.hold_reservations(false);
    bench.wait_tx(retx, 40000);

    const Job& j = bench.job(id);
    bench.stats.expect(j.done_error == 1 && j.done_stored == 0, "read error ahead of dispatch fails its job",
                       bench.cycle(), j.done_error, j.done_stored);
    bench.stats.expect(bench.ahead_hits(13) == hits + 1, "failed entry bound and served from the buffer",
                       bench.cycle(), static_cast<long>(bench.ahead_hits(13) - hits));
    bench.stats.expect(bench.reads_of(pages, reserved_from) == 0, "no second read after a failed read ahead",
                       bench.cycle(), bench.reads_of(pages, reserved_from));
    bench.stats.expect(j.pages_written == 0, "no write-back after a failed read ahead", bench.cycle(),
                       j.pages_written);
    int again = bench.post_tx(13, 2, 1, 384, ncb, {{0}}, {}, false);
    bench.wait_tx(again, 40000);
    bench.stats.expect(bench.job(bench.tx(again).jobs[0]).act == kActAppend,
                       "process dropped after a failed read ahead", bench.cycle());
  }
  bench.flush_all();

  // A retransmission refused by the parser (ERR_ITER, for example) is reported ahead with harq_en
  // clear, as gdr_core does, and leaves without a reservation. Its block has four written pages,
  // none of which may be read, while the job behind it is read ahead as usual.
  {
    Knobs directed = calm;
    directed.random_traffic = false;
    bench.run(0, directed);
    const int ncb = 4 * kPageLlrs;
    int rv0 = bench.post_tx(11, 6, 1, 384, ncb, {{0, 1, 2, 3}}, {}, false);
    int other = bench.post_tx(11, 7, 1, 384, 2 * kPageLlrs, {{0, 1}}, {}, false);
    bench.wait_tx(rv0, 40000);
    bench.wait_tx(other, 40000);
    bench.run(200, directed);
    const std::set<uint32_t> pages = bench.block_pages(bench.tx(rv0).jobs[0]);
    bench.hold_reservations(true);
    const uint64_t from = bench.cycle();
    bench.post_unreserved(11, 6, 1, 384, ncb, 0, 0);
    int behind = bench.post_tx(11, 7, 1, 384, 2 * kPageLlrs, {{0, 1}}, {}, false);
    bench.stats.expect(bench.wait_ahead_pages(2, 2000), "job behind a refused one read ahead", bench.cycle(),
                       static_cast<long>(bench.ahead_pages()));
    bench.run(1000, directed);
    bench.stats.expect(bench.ahead_pages() == 2 && bench.reads_since(from) == 2,
                       "reads ahead for the job behind only", bench.cycle(), static_cast<long>(bench.ahead_pages()),
                       bench.reads_since(from));
    bench.hold_reservations(false);
    bench.wait_tx(behind, 40000);
    bench.stats.expect(bench.reads_of(pages, from) == 0, "no read for a refused retransmission", bench.cycle(),
                       bench.reads_of(pages, from));
  }
  bench.flush_all();

  bench.reset_in_traffic();
  bench.run(30000, slow);
  bench.flush_all();
  std::printf("harq_mgr %d pages: %llu prefetches served from the buffer, pages held in %llu cycles, at most %llu\n",
              kPages, (unsigned long long)bench.ahead_hits(), (unsigned long long)bench.ahead_busy_cycles(),
              (unsigned long long)bench.ahead_max_pages());
  bench.stats.expect(bench.ahead_hits() > 100, "prefetches served from the buffer", bench.cycle());

  std::printf("harq_mgr %d pages: %llu jobs done, %llu appends, %llu combines, %llu refused, %llu errors\n", kPages,
              (unsigned long long)bench.jobs_done(), (unsigned long long)bench.appends(),
              (unsigned long long)bench.combines(), (unsigned long long)bench.refusals(),
              (unsigned long long)bench.errors());
  bool enough = bench.jobs_done() > 1000 && bench.combines() > 100 && bench.appends() > 100 && bench.errors() > 5 &&
                bench.refusals() > 10;
  bench.stats.expect(enough, "traffic covered every action", bench.cycle());
  std::printf("harq_mgr %d pages: %llu reservations whose action depends on the order of a completion, "
              "%llu chains parked at most\n",
              kPages, (unsigned long long)bench.either_actions(), (unsigned long long)bench.most_parked());
  std::printf("unit-harq_mgr: %llu checks, %llu mismatches, seed %llu\n", (unsigned long long)bench.stats.checks,
              (unsigned long long)bench.stats.mismatches, seed);
  top->final();
  gdr_write_coverage(top->contextp());
  return (bench.stats.mismatches == 0 && bench.stats.checks > 0) ? 0 : 1;
}
