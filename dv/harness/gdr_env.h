#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "gdr_axi_mem.h"
#include "gdr_model.h"
#include "gdr_reg_bus.h"
#include "gdr_sim.h"
#include "gdr_stimulus.h"
#include "gdr_stream.h"

namespace gdr_tb {

constexpr int kQueues = 16;
constexpr int kInlineRing = 32;

struct Options {
  uint64_t seed = 1;
  int latency = 20;
  double backpressure = 0.0;
  uint64_t watchdog = 0;
  bool verbose = false;
  bool keep_going = false;
};

// Register settings of one queue. Defaults are the reset values except for
// the enable and the HARQ quota
struct QueueSetup {
  bool enable = true;
  int weight = 1;
  int harq_quota = 256;
  int pool_share = 32;
  int slot_limit = 4;
  int iter_cap = 31;
  int desc_log2 = 5;
  int cpl_log2 = 5;
  int irq_count = 1;
  int irq_timer = 0;
};

// One descriptor as the test posts it
struct Job {
  int queue = 0;
  gdr::Descriptor desc;
  std::vector<int8_t> llrs;
  const TransportBlock* tb = nullptr;

  // ERR_POOL or ERR_LLR_BUS, which the model cannot see by itself
  int status_in = gdr::kStOk;
  // status that replaces OK after the model ran the job normally
  int status_after_ok = gdr::kStOk;
  // the completion may also be FLUSHED
  bool may_flush = false;

  // inline build stream controls
  int generation = -1;         // -1 takes the ring wrap count
  bool stream = true;
  bool stream_last = true;
  int stream_delay = -1;       // cycles after the doorbell, -1 for random

  // look-aside address offsets, for ERR_ADDR
  uint64_t llr_offset = 0;
  uint64_t out_offset = 0;

  // filled by the environment
  int id = -1;
  int ring_index = 0;
  uint64_t posted = 0;
  uint64_t doorbell = 0;
  uint64_t completed = 0;
  bool desc_bus_error = false;
  bool out_bus_error = false;
  bool harq_bus_error = false;
  uint64_t llr_addr = 0;
  gdr::Completion cpl;
  bool done = false;
};

struct QueueTotals {
  uint64_t completed = 0;
  uint64_t errors = 0;
  uint64_t harq_not_stored = 0;
  uint64_t cycles = 0;
  uint64_t lost = 0;
  uint64_t ok = 0;
  uint64_t flushed = 0;
  uint64_t tbs_checked = 0;
  uint64_t hint_overrides = 0;
  uint64_t false_passes = 0;
};

class Env {
 public:
  Env(Dut& dut, VerilatedContext* context, const Options& options);
  ~Env();

  Sim& sim() { return sim_; }
  Variant variant() const { return variant_; }
  bool look_aside() const { return variant_ == Variant::kLookAside; }
  int lanes() const { return lanes_; }
  const Options& options() const { return options_; }
  Rng& rng() { return rng_; }

  RegBus& regs() { return *regs_; }
  AxiSlaveMem* host() { return host_.get(); }
  AxiSlaveMem* card() { return card_.get(); }
  LlrSource* llr() { return llr_.get(); }
  OutSink* out() { return out_.get(); }
  SparseMemory& host_memory() { return host_memory_; }

  // Reset, identity check and global setup. Clears the scoreboard.
  void start(int reset_cycles = 8);
  // Reset in the middle of traffic: jobs in flight are forgotten
  void reset_in_traffic(int reset_cycles);
  // Identity check and global setup after a reset
  void identify();
  void setup_queue(int queue, const QueueSetup& setup);
  const QueueSetup& queue_setup(int queue) const { return setup_[static_cast<size_t>(queue)]; }
  void set_weight(int queue, int weight);
  void set_enable(int queue, bool enable);

  // Posts a job, waiting for ring space. Returns the job number.
  int submit(const Job& job, bool ring_doorbell = true);
  void doorbell(int queue);
  // Pauses completion consumption of a queue (ring left full)
  void pause_completions(int queue, bool paused);

  void step(uint64_t cycles = 1);
  void service();
  void poll(int queue);
  bool idle() const;
  void wait_idle(uint64_t timeout, const std::string& what);

  // Flush: request, wait for flush done, drop descriptors never fetched
  void flush(int queue, uint64_t timeout);

  // Final checks: statistics registers, free pages, leftovers
  void check_end();

  Job& job(int id) { return *jobs_.at(static_cast<size_t>(id)); }
  const QueueTotals& totals(int queue) const { return totals_[static_cast<size_t>(queue)]; }
  size_t pending(int queue) const { return pending_[static_cast<size_t>(queue)].size(); }
  uint64_t completions() const { return completions_; }
  gdr::HarqStore& harq() { return *harq_; }
  int total_pages() const { return total_pages_; }
  bool check_free_pages = true;
  bool check_stats = true;
  // fail when the design refuses HARQ pages that the model would grant
  bool strict_harq = true;

  // stream controls of the inline build
  int stream_delay_max = 40;

  uint32_t read_reg(uint32_t addr);
  void write_reg(uint32_t addr, uint32_t value);

  // engine-cycle budget of one iteration over the first layers rows
  static int iteration_budget(int bg, int layers);

 private:
  struct QueueState {
    int desc_size = kInlineRing;
    int cpl_size = kInlineRing;
    uint64_t desc_base = 0;
    uint64_t cpl_base = 0;
    uint16_t desc_pi = 0;
    uint16_t cpl_seen = 0;
    uint16_t cpl_ci = 0;
    uint16_t cpl_writes = 0;  // completion write responses, in request order
    bool paused = false;
    uint64_t last_poll = 0;
    std::vector<int> awaiting_doorbell;
    std::set<int> lost_positions;
    bool tb_open = false;
    bool tb_ok = true;
    bool tb_abandoned = false;
    uint64_t out_addr = 0;
    std::vector<uint8_t> out_bytes;  // inline build, chunks of the open block
    bool out_open = false;
  };

  struct ExpectChunk {
    int job = -1;
    bool optional = false;
    bool check_bytes = false;
    std::vector<uint8_t> tb_bytes;
  };

  struct OutBuffer {
    uint64_t size = 0;
    int queue = 0;
    std::vector<int> jobs;
  };

  void build_agents();
  void program_globals();
  void clear_state();
  void handle_completion(int queue, const uint8_t* raw);
  void check_completion(Job& job, const gdr::QueueStep& step);
  void match_chunks(int queue);
  void on_host_read(uint64_t addr, int beats, uint32_t resp);
  void on_host_write(const AxiWriteEvent& event);
  void on_card_error(bool write);
  void place_llrs(Job& job);
  uint64_t alloc(uint64_t& cursor, uint64_t lo, uint64_t hi, uint64_t size);
  void refresh_model_config(int queue);

  Options options_;
  Sim sim_;
  Variant variant_;
  int lanes_ = 384;
  Rng rng_;

  std::unique_ptr<RegBus> regs_;
  SparseMemory host_memory_;
  SparseMemory card_memory_;
  std::unique_ptr<AxiSlaveMem> host_;
  std::unique_ptr<AxiSlaveMem> card_;
  std::unique_ptr<LlrSource> llr_;
  std::unique_ptr<OutSink> out_;

  std::vector<QueueSetup> setup_;
  std::vector<QueueState> state_;
  std::vector<std::unique_ptr<Job>> jobs_;
  std::vector<std::deque<int>> pending_;
  std::vector<std::deque<ExpectChunk>> expect_chunks_;
  std::vector<std::deque<OutChunk>> chunks_;
  std::vector<QueueTotals> totals_;

  std::unique_ptr<gdr::HarqStore> harq_;
  std::vector<std::unique_ptr<gdr::QueueModel>> models_;
  int total_pages_ = 1024;
  uint64_t harq_base_ = 0;

  uint64_t llr_cursor_ = 0;
  uint64_t out_cursor_ = 0;
  std::map<uint64_t, int> llr_buffers_;       // base to job
  std::map<uint64_t, OutBuffer> out_buffers_;  // base to buffer
  uint64_t completions_ = 0;
  uint64_t last_sweep_ = 0;
  bool in_service_ = false;
  bool stats_valid_ = true;
};

}  // namespace gdr_tb
