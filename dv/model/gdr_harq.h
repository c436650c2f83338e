#pragma once

#include <vector>

#include "gdr_ratematch.h"

namespace gdr {

constexpr int kNumQueues = 16;
constexpr int kHarqProcs = 16;

// One process of one queue. Code blocks are stored in index order, so the
// stored count S is cbs.size() and the entry is empty when S is zero.
struct HarqProcess {
  bool ndi = false;
  int bg = 0;
  int zc = 0;
  int ncb = 0;
  long long last_admitted = -1;  // admission number of the last job
  std::vector<CbSoft> cbs;

  int stored() const { return static_cast<int>(cbs.size()); }
  int pages() const;
};

// Soft-bit storage and page accounting of the whole block
class HarqStore {
 public:
  // Quotas start at zero, the reset value of Q_HARQ_QUOTA. The inline
  // build has 1,024 pages.
  explicit HarqStore(int total_pages = 1024);

  void set_quota(int queue, int pages);
  int quota(int queue) const { return quota_[queue]; }
  int pages_used(int queue) const;
  int free_pages() const;

  HarqProcess& process(int queue, int proc);
  const HarqProcess& process(int queue, int proc) const;

  // True when pages more pages fit in the queue's quota and the free pool
  bool can_reserve(int queue, int pages) const;

  void drop_process(int queue, int proc);
  void drop_queue(int queue);

  long long next_admission() { return admissions_++; }

 private:
  int total_pages_;
  long long admissions_ = 0;
  std::vector<int> quota_;
  std::vector<std::vector<HarqProcess>> procs_;
};

}  // namespace gdr
