#include "gdr_harq.h"

#include <stdexcept>

namespace gdr {

int HarqProcess::pages() const {
  int count = 0;
  for (const CbSoft& cb : cbs) {
    count += static_cast<int>(cb.written.size());
  }
  return count;
}

HarqStore::HarqStore(int total_pages)
    : total_pages_(total_pages),
      quota_(kNumQueues, 0),
      procs_(kNumQueues, std::vector<HarqProcess>(kHarqProcs)) {}

void HarqStore::set_quota(int queue, int pages) {
  quota_.at(queue) = pages;
}

int HarqStore::pages_used(int queue) const {
  int count = 0;
  for (const HarqProcess& proc : procs_.at(queue)) {
    count += proc.pages();
  }
  return count;
}

int HarqStore::free_pages() const {
  int used = 0;
  for (int q = 0; q < kNumQueues; q++) {
    used += pages_used(q);
  }
  return total_pages_ - used;
}

HarqProcess& HarqStore::process(int queue, int proc) {
  return procs_.at(queue).at(proc);
}

const HarqProcess& HarqStore::process(int queue, int proc) const {
  return procs_.at(queue).at(proc);
}

bool HarqStore::can_reserve(int queue, int pages) const {
  return pages_used(queue) + pages <= quota_.at(queue) &&
         pages <= free_pages();
}

void HarqStore::drop_process(int queue, int proc) {
  HarqProcess& entry = process(queue, proc);
  entry.cbs.clear();
}

void HarqStore::drop_queue(int queue) {
  for (int p = 0; p < kHarqProcs; p++) {
    drop_process(queue, p);
  }
}

}  // namespace gdr
