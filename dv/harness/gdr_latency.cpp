#include "gdr_latency.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "gdr_sim.h"

namespace gdr_tb {

namespace {

constexpr int kSlots = 32;
constexpr int kQueueCount = 16;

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

const char* front_part_name(int part) {
  static const char* const names[kFrontParts] = {"held",     "doorbell",  "fetch",     "parse",
                                                 "queued",   "head_llrs", "head_elig", "beat_wait",
                                                 "beats",    "pool",      "bell_llrs"};
  return names[part];
}

LatencyLog& LatencyLog::instance() {
  static LatencyLog log;
  return log;
}

void LatencyLog::attach(Sim* sim) {
  if (sim != nullptr && watch_.sim != sim) {
    watch_.sim = sim;
    sim->add(&watch_);
  }
  sim_ = sim;
}

void LatencyLog::PortWatch::sample() {
  if (sim->in_reset()) {
    return;
  }
  LatencyLog& log = LatencyLog::instance();
  const Dut& dut = sim->dut();
  if (dut.probes.desc) {
    const int jid = static_cast<int>(dut.probes.desc_jid);
    log.event(kEventFetched, jid / kSlots, jid % kSlots, 0);
  }

  // inline stream
  if (dut.llr.tvalid && dut.llr.tready) {
    const int queue = static_cast<int>(dut.llr.tuser & 0xfu);
    const int slot = static_cast<int>((dut.llr.tuser >> 4) & 0x1fu);
    const size_t index = static_cast<size_t>(queue * kSlots + slot);
    streaming.resize(kQueueCount * kSlots, false);
    if (!streaming[index]) {
      log.event(kEventFirstBeat, queue, slot, 0);
    }
    streaming[index] = !dut.llr.tlast;
    if (dut.llr.tlast) {
      log.event(kEventLastBeat, queue, slot, 0);
    }
  }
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

// the job of this slot not yet dispatched or retired, or a new one
LatencyMarks& LatencyLog::waiting_without(int queue, int slot, bool LatencyMarks::*flag) {
  std::deque<LatencyMarks>& list = slots_[static_cast<size_t>(queue * kSlots + slot)];
  for (LatencyMarks& marks : list) {
    if (!marks.retired && !marks.dispatched && !(marks.*flag)) {
      return marks;
    }
  }
  list.push_back(LatencyMarks());
  return list.back();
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
  LatencyMarks* marks = nullptr;
  switch (kind) {
    case kEventFetched:
      marks = &waiting_without(queue, slot, &LatencyMarks::has_fetched);
      marks->has_fetched = true;
      marks->fetched = now;
      break;
    case kEventParsed:
      marks = &waiting_without(queue, slot, &LatencyMarks::has_parsed);
      marks->has_parsed = true;
      marks->parsed = now;
      break;
    case kEventFirstBeat:
      marks = &waiting_without(queue, slot, &LatencyMarks::has_first_beat);
      marks->has_first_beat = true;
      marks->first_beat = now;
      break;
    case kEventLastBeat:
      marks = &waiting_without(queue, slot, &LatencyMarks::has_last_beat);
      marks->has_last_beat = true;
      marks->last_beat = now;
      break;
    case kEventLlrDone:
      marks = &waiting_without(queue, slot, &LatencyMarks::has_llr_done);
      marks->has_llr_done = true;
      marks->llr_done = now;
      break;
    case kEventHead:
      marks = &waiting_without(queue, slot, &LatencyMarks::has_head);
      marks->has_head = true;
      marks->head = now;
      break;
    case kEventEligible:
      marks = &waiting_without(queue, slot, &LatencyMarks::has_eligible);
      marks->has_eligible = true;
      marks->eligible = now;
      break;
    case kEventDispatch:
    case kEventRetire:
      marks = &waiting_without(queue, slot, &LatencyMarks::dispatched);
      if (!marks->has_eligible) {
        marks->eligible = now;
      }
      if (kind == kEventRetire) {
        marks->retired = true;
      } else {
        marks->dispatched = true;
        marks->dispatch = now;
        marks->blocked = static_cast<uint64_t>(std::max(value, 0));
      }
      break;
    case kEventLoaded:
      marks = oldest_without(queue, slot, &LatencyMarks::has_loaded);
      if (marks != nullptr) {
        marks->has_loaded = true;
        marks->loaded = now;
      }
      break;
    case kEventStart:
      marks = oldest_without(queue, slot, &LatencyMarks::started);
      if (marks != nullptr) {
        marks->started = true;
        marks->start = now;
        marks->engine = value;
      }
      break;
    case kEventDone:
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

bool LatencyLog::split_front(const LatencyMarks& marks, const Posting& posting, uint64_t parts[kFrontParts],
                             bool present[kFrontParts]) {
  if (!marks.has_fetched || !marks.has_parsed || !marks.has_head || !marks.has_llr_done ||
      !(marks.dispatched || marks.retired)) {
    return false;
  }
  const uint64_t eligible = marks.eligible >= posting.arrival && marks.eligible <= marks.dispatch
                                ? marks.eligible
                                : marks.dispatch;

  // stages that add up to the time to eligible
  const uint64_t stages[] = {posting.arrival, posting.posted, posting.doorbell, marks.fetched,
                             marks.parsed,    marks.head,     marks.llr_done,   eligible};
  uint64_t reached = stages[0];
  for (int part = kHeld; part <= kHeadToEligible; part++) {
    const uint64_t next = std::max(reached, stages[part + 1]);
    parts[part] = next - reached;
    present[part] = true;
    reached = next;
  }

  // the LLR path beside them
  const uint64_t doorbell = posting.doorbell;
  present[kBeatWait] = marks.has_first_beat;
  parts[kBeatWait] = marks.has_first_beat && marks.first_beat > doorbell ? marks.first_beat - doorbell : 0;
  present[kBeats] = marks.has_first_beat && marks.has_last_beat;
  parts[kBeats] = present[kBeats] && marks.last_beat > marks.first_beat ? marks.last_beat - marks.first_beat : 0;
  present[kPool] = marks.has_last_beat;
  parts[kPool] = marks.has_last_beat && marks.llr_done > marks.last_beat ? marks.llr_done - marks.last_beat : 0;
  present[kDoorbellToLlrs] = true;
  parts[kDoorbellToLlrs] = marks.llr_done > doorbell ? marks.llr_done - doorbell : 0;
  return true;
}

bool add_front_split(const LatencyMarks& marks, const Posting& posting,
                     std::vector<std::vector<uint64_t>>& parts) {
  uint64_t values[kFrontParts];
  bool present[kFrontParts];
  if (!LatencyLog::split_front(marks, posting, values, present)) {
    return false;
  }
  parts.resize(kFrontParts);
  for (int part = 0; part < kFrontParts; part++) {
    if (present[part]) {
      parts[static_cast<size_t>(part)].push_back(values[part]);
    }
  }
  return true;
}

void print_front_split(const std::string& title, const std::vector<int>& queues,
                       const std::vector<std::vector<std::vector<uint64_t>>>& parts) {
  std::printf("%s: stages to eligible in cycles, p50/p99\n", title.c_str());
  std::printf("queue  jobs");
  for (int part = 0; part < kFrontParts; part++) {
    std::printf(" %13s", front_part_name(part));
  }
  std::printf("\n");
  for (size_t i = 0; i < queues.size(); i++) {
    const std::vector<std::vector<uint64_t>>& queue_parts = parts[i];
    std::printf("%5d %5zu", queues[i], queue_parts.empty() ? static_cast<size_t>(0) : queue_parts[0].size());
    for (int part = 0; part < kFrontParts; part++) {
      if (static_cast<size_t>(part) >= queue_parts.size() || queue_parts[static_cast<size_t>(part)].empty()) {
        std::printf(" %13s", "-");
        continue;
      }
      const std::vector<uint64_t>& values = queue_parts[static_cast<size_t>(part)];
      std::printf(" %6llu/%-6llu", static_cast<unsigned long long>(percentile(values, 0.50)),
                  static_cast<unsigned long long>(percentile(values, 0.99)));
    }
    std::printf("\n");
  }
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
