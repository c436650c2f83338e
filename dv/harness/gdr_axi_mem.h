#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "gdr_bus.h"
#include "gdr_sim.h"

namespace gdr_tb {

// Byte-addressed memory that allocates 4 KiB pages on first write. Bytes
// never written read as zero.
class SparseMemory {
 public:
  void write(uint64_t addr, const uint8_t* data, size_t count);
  void read(uint64_t addr, uint8_t* data, size_t count) const;
  std::vector<uint8_t> read(uint64_t addr, size_t count) const;
  void write_beat(uint64_t addr, const Beat& beat, uint32_t strb);
  Beat read_beat(uint64_t addr) const;
  void write32(uint64_t addr, uint32_t value);
  uint32_t read32(uint64_t addr) const;
  // Drops the pages that lie wholly inside the range
  void erase(uint64_t addr, size_t count);
  void clear() { pages_.clear(); }
  size_t pages() const { return pages_.size(); }

 private:
  static constexpr uint64_t kPage = 4096;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
};

// A window of the address map. Accesses outside every window fail the test
// once any window is declared.
struct Region {
  std::string name;
  uint64_t lo = 0;
  uint64_t hi = 0;
  bool readable = true;
  bool writable = true;
  uint64_t read_bursts = 0;
  uint64_t write_bursts = 0;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
};

// Error response for bursts that start in [lo, hi): the first skip matching
// bursts pass, the next count (all when negative) get resp. A rule with beat
// set matches read beats in [lo, hi) instead, and only those beats of their
// burst get resp.
struct ErrorRule {
  bool write = false;
  bool beat = false;
  uint64_t lo = 0;
  uint64_t hi = 0;
  int skip = 0;
  int count = 1;
  uint32_t resp = kRespSlvErr;
  int seen = 0;
  int hits = 0;
};

struct AxiSlaveConfig {
  std::string name = "axi";
  int read_latency = 20;
  int write_latency = 20;
  double backpressure = 0.0;
  bool interleave = true;
  int max_reads = 16;
  int max_writes = 16;
};

struct AxiWriteEvent {
  uint64_t addr = 0;
  Beat data{};
  uint32_t strb = 0;
  bool error = false;
};

class AxiSlaveMem : public Agent {
 public:
  AxiSlaveMem(Sim& sim, AxiBus& bus, SparseMemory& memory,
              const AxiSlaveConfig& config, uint64_t seed);

  void drive() override;
  void sample() override;
  void on_reset() override;
  std::string describe() const override;

  AxiSlaveConfig& config() { return config_; }
  void add_region(const Region& region) { regions_.push_back(region); }
  void clear_regions() { regions_.clear(); }
  const std::vector<Region>& regions() const { return regions_; }
  Region* region(const std::string& name);
  ErrorRule& add_error(const ErrorRule& rule);
  void clear_errors() { errors_.clear(); }
  int errors_injected() const;

  // Called for every beat when its burst is acknowledged
  std::function<void(const AxiWriteEvent&)> on_write;
  // Called when a read address is accepted, with the response it will get,
  // and again with one beat for each beat that a beat rule fails
  std::function<void(uint64_t addr, int beats, uint32_t resp)> on_read;

  bool idle() const { return reads_.empty() && writes_.empty() && early_w_.empty(); }
  int reads_outstanding() const { return static_cast<int>(reads_.size()); }
  int writes_outstanding() const { return static_cast<int>(writes_.size()); }
  int max_reads_seen() const { return max_reads_seen_; }
  int max_writes_seen() const { return max_writes_seen_; }
  uint64_t read_beats() const { return read_beats_; }
  uint64_t write_beats() const { return write_beats_; }

 private:
  struct ReadBurst {
    uint32_t id = 0;
    uint64_t addr = 0;
    int beats = 0;
    int sent = 0;
    uint64_t ready_at = 0;
    uint32_t resp = kRespOkay;
    std::vector<Beat> data;
    std::vector<uint32_t> beat_resp;
  };
  struct WriteBeat {
    Beat data{};
    uint32_t strb = 0;
    bool last = false;
  };
  struct WriteBurst {
    uint32_t id = 0;
    uint64_t addr = 0;
    int beats = 0;
    std::vector<WriteBeat> data;
    uint32_t resp = kRespOkay;
    uint64_t ready_at = 0;
    bool complete = false;
  };

  void check_address(bool write, uint32_t id, uint64_t addr, uint32_t len,
                     uint32_t size, uint32_t burst, uint32_t lock,
                     uint32_t cache, uint32_t prot, uint32_t qos);
  uint32_t match_error(bool write, uint64_t addr, bool beat = false);
  Region* find_region(uint64_t addr);
  void accept_ar();
  void accept_aw();
  void accept_w();
  void attach_beat(const WriteBeat& beat);
  void finish_write(WriteBurst& burst);
  void retire_b();
  int choose_read();
  int choose_write();
  void check_stable();

  Sim& sim_;
  AxiBus& bus_;
  SparseMemory& memory_;
  AxiSlaveConfig config_;
  Rng rng_;
  std::vector<Region> regions_;
  std::deque<ErrorRule> errors_;

  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<WriteBeat> early_w_;
  int read_current_ = -1;
  int write_current_ = -1;
  bool r_taken_ = false;
  bool b_taken_ = false;

  // payload held by the master while its valid waits for ready
  bool ar_waiting_ = false;
  bool aw_waiting_ = false;
  bool w_waiting_ = false;
  AxiBus held_{};

  int max_reads_seen_ = 0;
  int max_writes_seen_ = 0;
  uint64_t read_beats_ = 0;
  uint64_t write_beats_ = 0;
};

}  // namespace gdr_tb
