#pragma once

#include <cstdint>
#include <vector>

#include "gdr_descriptor.h"
#include "gdr_harq.h"
#include "gdr_ratematch.h"

namespace gdr {

constexpr int kEMax = 131064;
constexpr int kPoolPageLlrs = 64 * 32;
constexpr int kMaxCodeBlocks = 255;

// Defaults are the reset values of the queue registers
struct QueueConfig {
  int lanes = 384;            // LANES of the build
  bool look_aside = false;    // address checks of the look-aside build
  int iter_cap = 31;          // Q_ITER_CAP
  int pool_share_pages = 32;  // Q_POOL_SHARE, pages of 2,048 LLRs
};

// Parser checks in their order of precedence, after the descriptor bus
// check. sequence_fits is the code-block sequence result of the queue.
int check_descriptor(const Descriptor& desc, const QueueConfig& config,
                     bool sequence_fits);

int effective_iter_limit(const Descriptor& desc, const QueueConfig& config);

CbGeometry geometry_of(const Descriptor& desc);

// Events the model cannot know by itself. Fields left at -1 take the
// model's own answer.
struct JobHints {
  bool desc_bus_error = false;  // ERR_DESC_BUS on the descriptor fetch
  int llr_error = kStOk;        // ERR_POOL or ERR_LLR_BUS from the pool
  // Completion's HARQ-stored flag for a job the model would append. The
  // hardware refuses the pages while earlier blocks still hold pages that
  // the model has already freed.
  int harq_stored = -1;
  bool harq_bus_error = false;  // a HARQ access of the job failed
  bool out_bus_error = false;   // the output write of the job failed
  // 1 when the end of the previous transport block of this process was
  // served before this job's reservation, 0 when this job was admitted
  // first. Used with TbEndPolicy::kDeferred only.
  int tb_end_before = -1;
};

struct JobResult {
  int status = kStOk;
  long long admission = -1;  // HARQ admission number, -1 when not admitted
  bool decoded = false;
  HarqAction action = HarqAction::kNone;
  bool harq_stored = false;
  int layers = 0;
  int iterations = 0;
  bool converged = false;
  std::vector<uint8_t> bits;  // K' hard decisions of a decoded block
};

// HARQ action, rate recovery, combining, write-back and decoding of a job
// whose parser and LLR status is OK. Returns kStErrHarqGeom without a
// decode when the process holds blocks of another geometry.
JobResult run_job(const Descriptor& desc, const std::vector<int8_t>& llrs,
                  int queue, HarqStore& harq, const QueueConfig& config,
                  const JobHints& hints = {});

}  // namespace gdr
