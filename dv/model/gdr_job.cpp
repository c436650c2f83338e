#include "gdr_job.h"

#include <algorithm>

#include "gdr_basegraph.h"
#include "gdr_ldpc.h"
#include "gdr_segment.h"

namespace gdr {

CbGeometry geometry_of(const Descriptor& desc) {
  CbGeometry geom;
  geom.bg = desc.bg;
  geom.zc = desc.zc;
  geom.ils = lifting_set_index(desc.zc);
  geom.ncb = desc.ncb;
  geom.filler = desc.filler;
  return geom;
}

int effective_iter_limit(const Descriptor& desc, const QueueConfig& config) {
  return std::min(desc.iter_limit, config.iter_cap);
}

namespace {

int blocks_needed(int bg, int a) {
  const int kcb = bg == 1 ? 8448 : 3840;
  const int b = a + (a > 3824 ? 24 : 16);
  if (b <= kcb) {
    return 1;
  }
  return (b + kcb - 24 - 1) / (kcb - 24);
}

bool segmentation_agrees(const Descriptor& desc) {
  if (desc.tbs <= 0 || desc.tbs % 8 != 0) {
    return false;
  }
  const Segmentation seg = segment(desc.bg, desc.tbs);
  return seg.valid && seg.c == desc.cb_count && seg.zc == desc.zc &&
         seg.f == desc.filler;
}

}  // namespace

int check_descriptor(const Descriptor& desc, const QueueConfig& config,
                     bool sequence_fits) {
  if (!is_lifting_size(desc.zc) || desc.zc > config.lanes) {
    return kStErrZc;
  }
  if (desc.qm != 1 && desc.qm != 2 && desc.qm != 4 && desc.qm != 6 &&
      desc.qm != 8) {
    return kStErrQm;
  }
  if (desc.tbs > 0 && desc.tbs % 8 == 0 &&
      blocks_needed(desc.bg, desc.tbs) > kMaxCodeBlocks) {
    return kStErrBg;
  }
  if (!segmentation_agrees(desc)) {
    return kStErrFiller;
  }

  const CbGeometry geom = geometry_of(desc);
  if (desc.ncb < (geom.kb() + 2) * desc.zc || desc.ncb > geom.n()) {
    return kStErrNcb;
  }

  const long long span = static_cast<long long>(desc.ncb) - desc.filler;
  const long long share =
      static_cast<long long>(config.pool_share_pages) * kPoolPageLlrs;
  if (desc.e <= 0 || desc.e % desc.qm != 0 || desc.e > kEMax || span <= 0 ||
      desc.e > kMaxRepeats * span || desc.e > share) {
    return kStErrE;
  }
  if (!sequence_fits) {
    return kStErrCbSeq;
  }
  if (effective_iter_limit(desc, config) == 0) {
    return kStErrIter;
  }
  if (config.look_aside &&
      ((desc.llr_addr % 32) != 0 || (desc.out_addr % 32) != 0)) {
    return kStErrAddr;
  }
  return kStOk;
}

namespace {

// HARQ reservation at dispatch. Returns false for a geometry mismatch,
// which leaves the process untouched.
bool reserve_harq(const Descriptor& desc, const CbGeometry& geom, int queue,
                  HarqStore& harq, const JobHints& hints, HarqAction& action,
                  long long& admission) {
  action = HarqAction::kNone;
  if (!desc.harq_en) {
    return true;
  }
  HarqProcess& proc = harq.process(queue, desc.harq_proc);

  // new-data flush, then the geometry check
  if (proc.stored() > 0 && proc.ndi != desc.ndi) {
    harq.drop_process(queue, desc.harq_proc);
  }
  if (proc.stored() > 0 &&
      (proc.bg != geom.bg || proc.zc != geom.zc || proc.ncb != geom.ncb)) {
    return false;
  }

  proc.ndi = desc.ndi;
  admission = harq.next_admission();
  proc.last_admitted = admission;

  const int index = desc.cb_index;
  if (index < proc.stored()) {
    action = HarqAction::kCombine;
  } else if (index == proc.stored()) {
    bool granted = harq.can_reserve(queue, geom.pages());
    if (hints.harq_stored >= 0) {
      granted = hints.harq_stored != 0;
    }
    if (granted) {
      action = HarqAction::kAppend;
      if (proc.stored() == 0) {
        proc.bg = geom.bg;
        proc.zc = geom.zc;
        proc.ncb = geom.ncb;
      }
      proc.cbs.emplace_back();
      proc.cbs.back().reset(geom.pages());
    }
  }
  return true;
}

}  // namespace

JobResult run_job(const Descriptor& desc, const std::vector<int8_t>& llrs,
                  int queue, HarqStore& harq, const QueueConfig& config,
                  const JobHints& hints) {
  JobResult result;
  const CbGeometry geom = geometry_of(desc);
  HarqAction action = HarqAction::kNone;
  if (!reserve_harq(desc, geom, queue, harq, hints, action,
                    result.admission)) {
    result.status = kStErrHarqGeom;
    return result;
  }
  result.action = action;

  const Recovered fresh = rate_recover(geom, desc.rv, desc.qm, llrs);
  CbSoft* stored = nullptr;
  if (action != HarqAction::kNone) {
    stored = &harq.process(queue, desc.harq_proc).cbs.at(desc.cb_index);
  }
  const Combined combined = combine(geom, fresh, action, stored);
  if (stored != nullptr) {
    write_back(geom, combined, *stored);
    result.harq_stored = true;
  }

  const DecodeResult decoded =
      decode_cb(initial_posterior(geom, combined,
                                  effective_iter_limit(desc, config),
                                  desc.et_en));
  result.decoded = true;
  result.layers = active_layers(geom, combined.highest);
  result.iterations = decoded.iterations;
  result.converged = decoded.converged;
  result.bits.assign(decoded.hard.begin(),
                     decoded.hard.begin() + geom.kprime());
  return result;
}

}  // namespace gdr
