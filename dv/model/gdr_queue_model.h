#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

#include "gdr_descriptor.h"
#include "gdr_harq.h"
#include "gdr_job.h"

namespace gdr {

// What one queue must produce for one job, in submission order: the
// completion and the output chunk of the code block. The chunk starts at
// byte chunk_offset of the transport block. tb_bytes holds the whole
// transport block on its last code block when every chunk was written.
struct QueueStep {
  JobResult job;
  Completion cpl;
  bool writes_output = false;
  size_t chunk_offset = 0;
  std::vector<uint8_t> chunk;
  bool tb_done = false;
  std::vector<uint8_t> tb_bytes;
};

// When a passing transport block frees its process. The hardware frees it
// only if no later job of the process was admitted before the end of the
// block was served. kImmediate assumes every end is served before the next
// job of the process, which holds when jobs run one at a time. kDeferred
// leaves the answer to JobHints::tb_end_before of that next job.
enum class TbEndPolicy { kImmediate, kDeferred };

struct QueueModelConfig {
  QueueConfig queue;
  TbEndPolicy tb_end = TbEndPolicy::kImmediate;
};

class QueueModel {
 public:
  QueueModel(int queue, HarqStore& harq, QueueModelConfig config = {});

  // ring_index is the descriptor's ring index for the completion.
  QueueStep push(const Descriptor& desc, const std::vector<int8_t>& llrs,
                 int ring_index, const JobHints& hints = {});

  // Completion of a fetched job cancelled by a queue flush. Call
  // flush_done() once every such job has been passed.
  QueueStep flushed(const Descriptor& desc, int ring_index);
  void flush_done();

  int queue() const { return queue_; }
  QueueModelConfig& config() { return config_; }

 private:
  // transport block as the output packer sees it
  struct Transport {
    bool open = false;
    bool abandoned = false;
    int tbs = 0;
    int cb_count = 0;
    int next_index = 0;
    int bg = 1;
    size_t bytes_written = 0;
    std::vector<uint8_t> bits;  // payloads so far, transport-block CRC included
  };

  bool sequence_fits(const Descriptor& desc) const;
  void advance_sequence(const Descriptor& desc);
  void release(const Descriptor& desc, QueueStep& step);
  void tb_end(const Descriptor& desc, const QueueStep& step);
  void settle_tb_end(const Descriptor& desc, const JobHints& hints);

  int queue_;
  HarqStore& harq_;
  QueueModelConfig config_;
  bool in_progress_ = false;
  int seq_tbs_ = 0;
  int seq_count_ = 0;
  int seq_next_ = 0;
  Transport transport_;
  std::vector<long long> pending_free_;  // admission number per process
};

// Payload bytes of a transport block, bit i in bit 7 - (i mod 8) of byte
// floor(i / 8)
std::vector<uint8_t> pack_bits(const std::vector<uint8_t>& bits, size_t count);

}  // namespace gdr
