#include "gdr_latency.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "gdr_sim.h"

namespace gdr_tb {

namespace {

constexpr int kSlots = 32;
constexpr int kQueueCount = 16;

enum EventKind { kEligible, kDispatch, kRetire, kLoaded, kStart, kDone };

uint64_t percentile(std::vector<uint64_t> values, double fraction) {
  if (values.empty()) {
    return 0;
  }
  std::sort(values.begin(), values.end());
  const size_t rank = static_cast<size_t>(std::ceil(fraction * static_cast<double>(values.size())));
  return values[std::min(values.size() - 1, rank == 0 ? 0 : rank - 1)];
}

}  // namespace

const char* latency_part_name(int part) {
  static const char* const names[kLatencyParts] = {"to_eligible", "credit_wait", "bank_wait", "load",
                                                   "loaded_start", "decode", "readout"};
  return names[part];
}

LatencyLog& LatencyLog::instance() {
  static LatencyLog log;
  return log;
}

void LatencyLog::clear() {
  slots_.assign(kQueueCount * kSlots, std::deque<LatencyMarks>());
  events_ = 0;
}

LatencyMarks* LatencyLog::oldest_without(int queue, int slot, bool LatencyMarks::*flag) {
  std::deque<LatencyMarks>& list = slots_[static_cast<size_t>(queue * kSlots + slot)];
  for (LatencyMarks& marks : list) {
    if (!marks.retired && !(marks.*flag)) {
      return &marks;
    }
  }
  return nullptr;
}

void LatencyLog::event(int kind, int queue, int slot, int value) {
  if (sim_ == nullptr || queue < 0 || queue >= kQueueCount || slot < 0 || slot >= kSlots) {
    return;
  }
  if (slots_.empty()) {
    clear();
  }
  events_++;
  const uint64_t now = sim_->cycle();
  std::deque<LatencyMarks>& list = slots_[static_cast<size_t>(queue * kSlots + slot)];
  LatencyMarks* marks = nullptr;
  switch (kind) {
    case kEligible:
      marks = oldest_without(queue, slot, &LatencyMarks::dispatched);
      if (marks == nullptr || marks->eligible != 0) {
        list.push_back(LatencyMarks());
        marks = &list.back();
      }
      marks->eligible = now;
      break;
    case kDispatch:
    case kRetire:
      marks = oldest_without(queue, slot, &LatencyMarks::dispatched);
      if (marks == nullptr) {
        list.push_back(LatencyMarks());
        marks = &list.back();
        marks->eligible = now;
      }
      if (kind == kRetire) {
        marks->retired = true;
      } else {
        marks->dispatched = true;
        marks->dispatch = now;
        marks->blocked = static_cast<uint64_t>(std::max(value, 0));
      }
      break;
    case kLoaded:
      marks = oldest_without(queue, slot, &LatencyMarks::has_loaded);
      if (marks != nullptr) {
        marks->has_loaded = true;
        marks->loaded = now;
      }
      break;
    case kStart:
      marks = oldest_without(queue, slot, &LatencyMarks::started);
      if (marks != nullptr) {
        marks->started = true;
        marks->start = now;
        marks->engine = value;
      }
      break;
    case kDone:
      marks = oldest_without(queue, slot, &LatencyMarks::has_done);
      if (marks != nullptr) {
        marks->has_done = true;
        marks->done = now;
      }
      break;
    default:
      break;
  }
}

bool LatencyLog::take(int queue, int slot, LatencyMarks& marks) {
  if (slots_.empty()) {
    return false;
  }
  std::deque<LatencyMarks>& list = slots_[static_cast<size_t>(queue * kSlots + (slot % kSlots))];
  if (list.empty()) {
    return false;
  }
  marks = list.front();
  list.pop_front();
  return !marks.retired && marks.dispatched && marks.has_loaded && marks.started && marks.has_done;
}

bool LatencyLog::split(const LatencyMarks& marks, uint64_t arrival, uint64_t completed,
                       uint64_t parts[kLatencyParts]) {
  if (!(arrival <= marks.dispatch && marks.dispatch <= marks.loaded && marks.loaded <= marks.start &&
        marks.start <= marks.done && marks.done <= completed)) {
    return false;
  }
  // a job whose eligibility went unseen counts as eligible at dispatch
  const uint64_t eligible = marks.eligible >= arrival && marks.eligible <= marks.dispatch ? marks.eligible
                                                                                        : marks.dispatch;
  const uint64_t waited = marks.dispatch - eligible;
  const uint64_t blocked = std::min(marks.blocked, waited);
  parts[kToEligible] = eligible - arrival;
  parts[kCreditWait] = waited - blocked;
  parts[kBankWait] = blocked;
  parts[kLoad] = marks.loaded - marks.dispatch;
  parts[kLoadedToStart] = marks.start - marks.loaded;
  parts[kDecode] = marks.done - marks.start;
  parts[kReadout] = completed - marks.done;
  return true;
}

void print_latency_split(const std::string& title, const std::vector<int>& queues,
                         const std::vector<std::vector<std::vector<uint64_t>>>& parts) {
  std::printf("%s: latency parts in cycles, p50/p99\n", title.c_str());
  std::printf("queue  jobs");
  for (int part = 0; part < kLatencyParts; part++) {
    std::printf(" %13s", latency_part_name(part));
  }
  std::printf("\n");
  for (size_t i = 0; i < queues.size(); i++) {
    std::printf("%5d %5zu", queues[i], parts[i][0].size());
    for (int part = 0; part < kLatencyParts; part++) {
      const std::vector<uint64_t>& values = parts[i][static_cast<size_t>(part)];
      std::printf(" %6llu/%-6llu", static_cast<unsigned long long>(percentile(values, 0.50)),
                  static_cast<unsigned long long>(percentile(values, 0.99)));
    }
    std::printf("\n");
  }
}

}  // namespace gdr_tb

extern "C" void gdr_latency_event(int kind, int queue, int slot, int value) {
  gdr_tb::LatencyLog::instance().event(kind, queue, slot, value);
}
