#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace gdr_tb {

class Sim;

// Scheduling events of one job, in simulation cycles
struct LatencyMarks {
  uint64_t eligible = 0;
  uint64_t dispatch = 0;
  uint64_t blocked = 0;  // cycles the eligible head found no bank or output slot
  uint64_t loaded = 0;
  uint64_t start = 0;
  uint64_t done = 0;
  int engine = -1;
  bool dispatched = false;
  bool has_loaded = false;
  bool started = false;
  bool has_done = false;
  bool retired = false;
};

// The parts of one job's latency, arrival to completion
enum LatencyPart {
  kToEligible,
  kCreditWait,
  kBankWait,
  kLoad,
  kLoadedToStart,
  kDecode,
  kReadout,
  kLatencyParts
};

const char* latency_part_name(int part);

// Collects the events that the scheduler probe reports. Events of one ring
// slot arrive in job order, so each slot keeps a list in that order.
class LatencyLog {
 public:
  static LatencyLog& instance();

  void attach(const Sim* sim) { sim_ = sim; }
  void clear();
  void event(int kind, int queue, int slot, int value);

  // Marks of the oldest job of this slot not yet taken; false when the job was
  // retired or its events are incomplete
  bool take(int queue, int slot, LatencyMarks& marks);

  // Splits a completed job; false when the marks are incomplete
  static bool split(const LatencyMarks& marks, uint64_t arrival, uint64_t completed,
                    uint64_t parts[kLatencyParts]);

  uint64_t events() const { return events_; }

 private:
  LatencyMarks* oldest_without(int queue, int slot, bool LatencyMarks::*flag);

  const Sim* sim_ = nullptr;
  std::vector<std::deque<LatencyMarks>> slots_;
  uint64_t events_ = 0;
};

// Table of p50 and p99 of every part per queue
void print_latency_split(const std::string& title, const std::vector<int>& queues,
                         const std::vector<std::vector<std::vector<uint64_t>>>& parts);

}  // namespace gdr_tb
