#include "gdr_queue_model.h"

#include "gdr_crc.h"
#include "gdr_segment.h"

namespace gdr {

std::vector<uint8_t> pack_bits(const std::vector<uint8_t>& bits, size_t count) {
  std::vector<uint8_t> bytes((count + 7) / 8, 0);
  for (size_t i = 0; i < count && i < bits.size(); i++) {
    if (bits[i]) {
      bytes[i / 8] = static_cast<uint8_t>(bytes[i / 8] | (0x80u >> (i % 8)));
    }
  }
  return bytes;
}

QueueModel::QueueModel(int queue, HarqStore& harq, QueueModelConfig config)
    : queue_(queue),
      harq_(harq),
      config_(config),
      pending_free_(kHarqProcs, -1) {}

bool QueueModel::sequence_fits(const Descriptor& desc) const {
  if (desc.cb_index == 0) {
    return true;
  }
  return in_progress_ && desc.cb_index == seq_next_ &&
         desc.tbs == seq_tbs_ && desc.cb_count == seq_count_;
}

void QueueModel::advance_sequence(const Descriptor& desc) {
  seq_tbs_ = desc.tbs;
  seq_count_ = desc.cb_count;
  seq_next_ = desc.cb_index + 1;
  // the index and count fields are 8 bits wide
  in_progress_ = desc.cb_index != ((desc.cb_count - 1) & 0xff);
}

void QueueModel::settle_tb_end(const Descriptor& desc, const JobHints& hints) {
  if (!desc.harq_en || pending_free_[desc.harq_proc] < 0) {
    return;
  }
  const long long admission = pending_free_[desc.harq_proc];
  pending_free_[desc.harq_proc] = -1;
  if (hints.tb_end_before == 0) {
    return;
  }
  if (harq_.process(queue_, desc.harq_proc).last_admitted == admission) {
    harq_.drop_process(queue_, desc.harq_proc);
  }
}

QueueStep QueueModel::push(const Descriptor& desc,
                           const std::vector<int8_t>& llrs, int ring_index,
                           const JobHints& hints) {
  QueueStep step;

  // parser
  bool fits = false;
  int status = kStErrDescBus;
  if (!hints.desc_bus_error) {
    fits = sequence_fits(desc);
    status = check_descriptor(desc, config_.queue, fits);
    if (fits) {
      advance_sequence(desc);
    }
  }

  // scheduler retirement
  if (status == kStOk && hints.llr_error != kStOk) {
    status = hints.llr_error;
  }
  if (status == kStOk && static_cast<int>(llrs.size()) != desc.e) {
    status = kStErrLlrCount;
  }

  if (status == kStOk) {
    settle_tb_end(desc, hints);
    step.job = run_job(desc, llrs, queue_, harq_, config_.queue, hints);
  } else {
    step.job.status = status;
  }

  // a failed HARQ access drops the process and the job's output
  if (step.job.decoded && hints.harq_bus_error) {
    step.job.status = kStErrHarqBus;
    step.job.harq_stored = false;
    if (desc.harq_en) {
      harq_.drop_process(queue_, desc.harq_proc);
    }
  }

  step.cpl.tag = desc.tag;
  step.cpl.status = step.job.status;
  step.cpl.queue = queue_;
  step.cpl.ring_index = ring_index;
  step.cpl.tb_last = desc.cb_index == desc.cb_count - 1;
  if (step.job.decoded) {
    step.cpl.harq_stored = step.job.harq_stored;
    step.cpl.converged = step.job.converged;
    step.cpl.iterations = step.job.iterations;
  }

  release(desc, step);
  if (step.writes_output && hints.out_bus_error) {
    step.cpl.status = kStErrOutBus;
  }
  return step;
}

void QueueModel::release(const Descriptor& desc, QueueStep& step) {
  const bool read = step.job.decoded && step.job.status == kStOk;
  if (read && desc.cb_count > 1) {
    step.cpl.cb_crc_ok = crc_bits(step.job.bits, CrcType::kCrc24b) == 0;
  }

  const bool last = desc.cb_index == desc.cb_count - 1;
  if (desc.cb_index == 0) {
    transport_ = Transport();
    transport_.open = true;
    transport_.tbs = desc.tbs;
    transport_.cb_count = desc.cb_count;
    transport_.bg = desc.bg;
  } else if (!transport_.open || desc.cb_index != transport_.next_index) {
    return;
  }
  transport_.next_index = desc.cb_index + 1;

  if (!read) {
    transport_.abandoned = true;
  }
  if (!transport_.abandoned) {
    const int cb_crc = desc.cb_count > 1 ? 24 : 0;
    transport_.bits.insert(transport_.bits.end(), step.job.bits.begin(),
                           step.job.bits.end() - cb_crc);
    const size_t end_bit = transport_.bits.size();
    const size_t payload_bits =
        last ? static_cast<size_t>(transport_.tbs) : end_bit;
    const size_t end_byte = last ? (payload_bits + 7) / 8 : end_bit / 8;
    const std::vector<uint8_t> bytes = pack_bits(transport_.bits, payload_bits);
    step.writes_output = true;
    step.chunk_offset = transport_.bytes_written;
    step.chunk.assign(bytes.begin() + transport_.bytes_written,
                      bytes.begin() + end_byte);
    transport_.bytes_written = end_byte;
  }

  if (last) {
    step.tb_done = true;
    bool pass = !transport_.abandoned;
    if (pass) {
      const Segmentation seg = segment(transport_.bg, transport_.tbs);
      const size_t b = static_cast<size_t>(seg.b);
      pass = seg.valid && transport_.bits.size() >= b &&
             crc_bits(transport_.bits, tb_crc_type(transport_.tbs), 0, b) == 0;
      step.tb_bytes = pack_bits(transport_.bits, transport_.tbs);
    }
    step.cpl.tb_crc_ok = pass;
    transport_.open = false;
    tb_end(desc, step);
  }
  if (read && desc.cb_count == 1) {
    step.cpl.cb_crc_ok = step.cpl.tb_crc_ok;
  }
}

void QueueModel::tb_end(const Descriptor& desc, const QueueStep& step) {
  if (!step.cpl.tb_crc_ok || !desc.harq_en || step.job.admission < 0) {
    return;
  }
  if (config_.tb_end == TbEndPolicy::kDeferred) {
    pending_free_[desc.harq_proc] = step.job.admission;
    return;
  }
  if (harq_.process(queue_, desc.harq_proc).last_admitted ==
      step.job.admission) {
    harq_.drop_process(queue_, desc.harq_proc);
  }
}

QueueStep QueueModel::flushed(const Descriptor& desc, int ring_index) {
  QueueStep step;
  step.job.status = kStFlushed;
  step.cpl.tag = desc.tag;
  step.cpl.status = kStFlushed;
  step.cpl.queue = queue_;
  step.cpl.ring_index = ring_index;
  step.cpl.tb_last = desc.cb_index == desc.cb_count - 1;
  return step;
}

void QueueModel::flush_done() {
  harq_.drop_queue(queue_);
  in_progress_ = false;
  transport_ = Transport();
  pending_free_.assign(kHarqProcs, -1);
}

}  // namespace gdr
