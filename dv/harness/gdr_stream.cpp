#include "gdr_stream.h"

#include <algorithm>
#include <sstream>

namespace gdr_tb {

namespace {

// input tuser fields
constexpr int kInSlotLsb = 4;
constexpr int kInGenLsb = 9;

// output tuser fields
constexpr int kOutQueueLsb = 32;
constexpr int kOutStatusLsb = 36;
constexpr int kOutCbCrc = 41;
constexpr int kOutTbCrc = 42;
constexpr int kOutChunkLast = 43;
constexpr int kOutReservedLsb = 44;

uint32_t low_mask(int bytes) {
  return bytes >= 32 ? 0xffffffffu : ((1u << bytes) - 1u);
}

}  // namespace

uint32_t llr_tuser(int queue, int slot, int generation) {
  return (static_cast<uint32_t>(queue) & 0xfu) |
         ((static_cast<uint32_t>(slot) & 0x1fu) << kInSlotLsb) |
         ((static_cast<uint32_t>(generation) & 0xffu) << kInGenLsb);
}

int StreamJob::beat_size(int beat) const {
  if (!beat_llrs.empty()) {
    return beat_llrs[static_cast<size_t>(beat)];
  }
  const size_t first = static_cast<size_t>(beat) * kBeatLlrs;
  return static_cast<int>(std::min<size_t>(kBeatLlrs, llrs.size() - first));
}

LlrSource::LlrSource(Sim& sim, AxisLlrBus& bus, uint64_t seed)
    : sim_(sim), bus_(bus), rng_(seed) {}

void LlrSource::add(const StreamJob& job) {
  jobs_.push_back(job);
  StreamJob& added = jobs_.back();
  if (split_max <= 0 || !added.beat_llrs.empty()) {
    return;
  }
  int left = static_cast<int>(added.llrs.size());
  while (left > 0) {
    const int count = std::min(left, rng_.uniform(1, std::min(split_max, kBeatLlrs)));
    added.beat_llrs.push_back(count);
    left -= count;
  }
}

bool LlrSource::idle() const { return jobs_.empty() && (!bus_.tvalid || taken_); }

void LlrSource::cancel_queue(int queue) {
  std::deque<StreamJob> kept;
  for (size_t i = 0; i < jobs_.size(); i++) {
    const bool presenting = bus_.tvalid && !taken_ && static_cast<int>(i) == current_;
    if (presenting || static_cast<int>(jobs_[i].tuser & 0xfu) != queue) {
      kept.push_back(jobs_[i]);
    }
  }
  if (bus_.tvalid && !taken_ && current_ >= 0) {
    // the beat on the bus must stay until taken, so its job is kept
    for (size_t i = 0; i < kept.size(); i++) {
      if (kept[i].job == jobs_[static_cast<size_t>(current_)].job &&
          kept[i].tuser == jobs_[static_cast<size_t>(current_)].tuser) {
        current_ = static_cast<int>(i);
      }
    }
  }
  jobs_.swap(kept);
}

void LlrSource::clear() {
  jobs_.clear();
  current_ = -1;
  taken_ = false;
  bus_.tvalid = false;
}

void LlrSource::on_reset() { clear(); }

void LlrSource::drive() {
  if (sim_.in_reset()) {
    bus_.tvalid = false;
    return;
  }
  if (taken_) {
    bus_.tvalid = false;
    taken_ = false;
  }
  if (bus_.tvalid) {
    return;
  }
  if (rng_.chance(gap)) {
    return;
  }
  std::vector<int> ready;
  int oldest[16];
  std::fill(oldest, oldest + 16, -1);
  for (size_t i = 0; i < jobs_.size(); i++) {
    if (jobs_[i].start_at <= sim_.cycle()) {
      const int queue = static_cast<int>(jobs_[i].tuser & 0xfu);
      if (oldest[queue] < 0) {
        oldest[queue] = static_cast<int>(i);
      }
      ready.push_back(static_cast<int>(i));
      if (!interleave && !round_robin) {
        break;
      }
    }
  }
  if (ready.empty()) {
    return;
  }
  if (round_robin) {
    for (int step = 1; step <= 16; step++) {
      const int queue = (last_queue_ + step) % 16;
      if (oldest[queue] >= 0) {
        current_ = oldest[queue];
        last_queue_ = queue;
        break;
      }
    }
  } else {
    current_ = ready[rng_.next() % ready.size()];
  }
  const StreamJob& job = jobs_[static_cast<size_t>(current_)];
  const size_t first = job.sent_llrs;
  const int count = job.beat_size(job.sent);
  bus_.tdata.fill(0);
  for (int i = 0; i < count; i++) {
    const uint32_t byte = static_cast<uint8_t>(job.llrs[first + static_cast<size_t>(i)]);
    bus_.tdata[static_cast<size_t>(i / 4)] |= byte << (8 * (i % 4));
  }
  bus_.tkeep = low_mask(count);
  bus_.tuser = job.tuser;
  bus_.tlast = job.last && job.sent + 1 == job.beats();
  bus_.tvalid = true;
}

void LlrSource::sample() {
  if (sim_.ports_quiet() && bus_.tready) {
    sim_.fail("input stream: TREADY high in reset or in the two cycles after it");
  }
  if (sim_.ports_quiet() || sim_.in_reset()) {
    return;
  }
  if (!bus_.tready) {
    sim_.fail("input stream: TREADY low outside reset");
    return;
  }
  if (!bus_.tvalid) {
    return;
  }
  beats_sent++;
  StreamJob& job = jobs_[static_cast<size_t>(current_)];
  job.sent_llrs += static_cast<size_t>(job.beat_size(job.sent));
  job.sent++;
  taken_ = true;
  if (job.sent == job.beats()) {
    job.done_at = sim_.cycle();
    const StreamJob finished = job;
    jobs_.erase(jobs_.begin() + current_);
    current_ = -1;
    if (on_done) {
      on_done(finished);
    }
  }
}

std::string LlrSource::describe() const {
  if (jobs_.empty()) {
    return std::string();
  }
  std::ostringstream text;
  text << "input stream: " << jobs_.size() << " jobs left, first tuser "
       << hex(jobs_.front().tuser) << " beat " << jobs_.front().sent << " of "
       << jobs_.front().beats() << ", start at " << jobs_.front().start_at;
  return text.str();
}

OutSink::OutSink(Sim& sim, AxisOutBus& bus, uint64_t seed)
    : sim_(sim), bus_(bus), rng_(seed) {}

void OutSink::on_reset() {
  open_ = false;
  waiting_ = false;
  chunk_ = OutChunk();
}

void OutSink::drive() {
  bus_.tready = sim_.in_reset() ? false : !rng_.chance(backpressure);
}

void OutSink::sample() {
  if (sim_.ports_quiet() && bus_.tvalid) {
    sim_.fail("output stream: TVALID high in reset or in the two cycles after it");
  }
  if (sim_.ports_quiet() || sim_.in_reset()) {
    return;
  }
  if (waiting_) {
    if (!bus_.tvalid) {
      sim_.fail("output stream: TVALID dropped before TREADY");
    } else if (bus_.tdata != held_.tdata || bus_.tkeep != held_.tkeep ||
               bus_.tuser != held_.tuser || bus_.tlast != held_.tlast) {
      sim_.fail("output stream: beat changed while waiting for TREADY");
    }
  }
  waiting_ = bus_.tvalid && !bus_.tready;
  held_ = bus_;
  if (!bus_.tvalid || !bus_.tready) {
    return;
  }

  beats++;
  const uint64_t user = bus_.tuser;
  const uint32_t tag = static_cast<uint32_t>(user);
  const int queue = static_cast<int>((user >> kOutQueueLsb) & 0xfu);
  const bool chunk_last = ((user >> kOutChunkLast) & 1u) != 0;
  if ((user >> kOutReservedLsb) != 0) {
    sim_.fail("output stream: reserved TUSER bits set");
  }
  if (open_ && (tag != chunk_.tag || queue != chunk_.queue)) {
    sim_.fail("output stream: chunk of queue " + std::to_string(chunk_.queue) + " tag " +
              hex(chunk_.tag) + " interrupted by queue " + std::to_string(queue) +
              " tag " + hex(tag));
  }
  if (!open_) {
    chunk_ = OutChunk();
    chunk_.tag = tag;
    chunk_.queue = queue;
    open_ = true;
  }
  chunk_.status = static_cast<int>((user >> kOutStatusLsb) & 0x1fu);
  chunk_.cb_crc_ok = ((user >> kOutCbCrc) & 1u) != 0;

  int count = 0;
  while (count < 32 && ((bus_.tkeep >> count) & 1u)) {
    count++;
  }
  if (bus_.tkeep != low_mask(count)) {
    sim_.fail("output stream: TKEEP " + hex(bus_.tkeep) + " is not a run of low bytes");
  }
  if (!chunk_last && count != 32) {
    sim_.fail("output stream: partial beat inside a chunk");
  }
  for (int i = 0; i < count; i++) {
    chunk_.bytes.push_back(static_cast<uint8_t>(bus_.tdata[static_cast<size_t>(i / 4)] >> (8 * (i % 4))));
  }
  if (bus_.tlast && !chunk_last) {
    sim_.fail("output stream: TLAST on a beat that does not end its chunk");
  }
  if (chunk_last) {
    chunk_.tb_last = bus_.tlast;
    chunk_.tb_crc_ok = bus_.tlast && ((user >> kOutTbCrc) & 1u) != 0;
    chunk_.cycle = sim_.cycle();
    open_ = false;
    if (on_chunk) {
      on_chunk(chunk_);
    }
  }
}

std::string OutSink::describe() const {
  if (!open_) {
    return std::string();
  }
  return "output stream: chunk of queue " + std::to_string(chunk_.queue) + " tag " +
         hex(chunk_.tag) + " open with " + std::to_string(chunk_.bytes.size()) + " bytes";
}

}  // namespace gdr_tb
