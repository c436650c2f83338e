#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "gdr_bus.h"
#include "gdr_sim.h"

namespace gdr_tb {

constexpr int kBeatLlrs = 32;

// LLRs of one job on the input stream
struct StreamJob {
  int job = -1;
  uint32_t tuser = 0;
  std::vector<int8_t> llrs;
  uint64_t start_at = 0;
  bool last = true;  // tlast on the final beat
  // LLRs of each beat, 1 to 32, whole beats when empty
  std::vector<int> beat_llrs;
  int sent = 0;      // beats taken
  size_t sent_llrs = 0;
  uint64_t done_at = 0;

  int beats() const {
    if (!beat_llrs.empty()) {
      return static_cast<int>(beat_llrs.size());
    }
    return static_cast<int>((llrs.size() + kBeatLlrs - 1) / kBeatLlrs);
  }
  int beat_size(int beat) const;
};

uint32_t llr_tuser(int queue, int slot, int generation);

class LlrSource : public Agent {
 public:
  LlrSource(Sim& sim, AxisLlrBus& bus, uint64_t seed);

  void add(const StreamJob& job);
  // Drops every job of the queue that has not finished
  void cancel_queue(int queue);
  void clear();
  bool idle() const;
  size_t pending() const { return jobs_.size(); }

  double gap = 0.0;         // chance of an idle cycle
  bool interleave = false;  // beats of ready jobs mixed at random
  bool round_robin = false;  // whole beats round robin over queues, oldest job first
  // beats before the last carry 1 to split_max LLRs, drawn at random; zero keeps whole beats
  int split_max = 0;
  std::function<void(const StreamJob&)> on_done;
  uint64_t beats_sent = 0;

  void drive() override;
  void sample() override;
  void on_reset() override;
  std::string describe() const override;

 private:
  Sim& sim_;
  AxisLlrBus& bus_;
  Rng rng_;
  std::deque<StreamJob> jobs_;
  int current_ = -1;
  bool taken_ = false;
  int last_queue_ = 0;
};

struct OutChunk {
  uint32_t tag = 0;
  int queue = 0;
  int status = 0;
  bool cb_crc_ok = false;
  bool tb_crc_ok = false;
  bool tb_last = false;
  std::vector<uint8_t> bytes;
  uint64_t cycle = 0;
};

class OutSink : public Agent {
 public:
  OutSink(Sim& sim, AxisOutBus& bus, uint64_t seed);

  double backpressure = 0.0;
  std::function<void(const OutChunk&)> on_chunk;
  uint64_t beats = 0;
  bool open() const { return open_; }

  void drive() override;
  void sample() override;
  void on_reset() override;
  std::string describe() const override;

 private:
  Sim& sim_;
  AxisOutBus& bus_;
  Rng rng_;
  bool open_ = false;
  OutChunk chunk_;
  bool waiting_ = false;
  AxisOutBus held_{};
};

}  // namespace gdr_tb
