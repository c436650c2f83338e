#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "gdr_sim.h"

namespace gdr_tb {

// Scheduling events of one job, in simulation cycles
struct LatencyMarks {
  uint64_t fetched = 0;  // descriptor handed to the parser
  uint64_t parsed = 0;   // job taken by the scheduler
  uint64_t first_beat = 0;
  uint64_t last_beat = 0;
  uint64_t llr_done = 0;  // pool completion seen by the scheduler
  uint64_t head = 0;      // read as its queue's head
  uint64_t eligible = 0;
  uint64_t dispatch = 0;
  uint64_t blocked = 0;  // cycles the eligible head found no bank or output slot
  uint64_t loaded = 0;
  uint64_t start = 0;
  uint64_t done = 0;
  int engine = -1;
  bool has_fetched = false;
  bool has_parsed = false;
  bool has_first_beat = false;
  bool has_last_beat = false;
  bool has_llr_done = false;
  bool has_head = false;
  bool has_eligible = false;
  bool dispatched = false;
  bool has_loaded = false;
  bool started = false;
  bool has_done = false;
  bool retired = false;
};

enum LatencyEvent {
  kEventEligible,
  kEventDispatch,
  kEventRetire,
  kEventLoaded,
  kEventStart,
  kEventDone,
  kEventParsed,
  kEventLlrDone,
  kEventHead,
  kEventFetched,
  kEventFirstBeat,
  kEventLastBeat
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

// Stages to eligible, which add up, then the LLR path beside them
enum FrontPart {
  kHeld,
  kDoorbell,
  kFetch,
  kParse,
  kQueued,
  kHeadLlrWait,
  kHeadToEligible,
  kBeatWait,
  kBeats,
  kPool,
  kDoorbellToLlrs,
  kFrontParts
};

const char* latency_part_name(int part);
const char* front_part_name(int part);

// Host side of one job
struct Posting {
  uint64_t arrival = 0;
  uint64_t posted = 0;
  uint64_t doorbell = 0;
};

// Collects the events that the scheduler probe reports and those seen on the
// descriptor handshake and the input stream. Events of one ring slot arrive
// in job order, so each slot keeps a list in that order.
class LatencyLog {
 public:
  static LatencyLog& instance();

  void attach(Sim* sim);
  void clear();
  void event(int kind, int queue, int slot, int value);

  // Marks of the oldest job of this slot not yet taken; false when the job was
  // retired or its events are incomplete
  bool take(int queue, int slot, LatencyMarks& marks);

  // Splits a completed job; false when the marks are incomplete
  static bool split(const LatencyMarks& marks, uint64_t arrival, uint64_t completed,
                    uint64_t parts[kLatencyParts]);

  // Splits the time to eligible; false without fetch, parse, head and LLR
  // events. Stream parts are absent for a job without beats.
  static bool split_front(const LatencyMarks& marks, const Posting& posting, uint64_t parts[kFrontParts],
                          bool present[kFrontParts]);

  uint64_t events() const { return events_; }

 private:
  // descriptor handshake and input stream beats, sampled at the ports
  class PortWatch : public Agent {
   public:
    void sample() override;
    void on_reset() override { streaming.clear(); }
    Sim* sim = nullptr;
    std::vector<bool> streaming;
  };

  LatencyMarks* oldest_without(int queue, int slot, bool LatencyMarks::*flag);
  LatencyMarks& waiting_without(int queue, int slot, bool LatencyMarks::*flag);

  Sim* sim_ = nullptr;
  PortWatch watch_;
  std::vector<std::deque<LatencyMarks>> slots_;
  uint64_t events_ = 0;
};

// Table of p50 and p99 of every part per queue
void print_latency_split(const std::string& title, const std::vector<int>& queues,
                         const std::vector<std::vector<std::vector<uint64_t>>>& parts);

// The same for the stages to eligible; a stage without values prints a dash
void print_front_split(const std::string& title, const std::vector<int>& queues,
                       const std::vector<std::vector<std::vector<uint64_t>>>& parts);

// Appends one job's stages to parts; false when they are incomplete
bool add_front_split(const LatencyMarks& marks, const Posting& posting,
                     std::vector<std::vector<uint64_t>>& parts);

}  // namespace gdr_tb
