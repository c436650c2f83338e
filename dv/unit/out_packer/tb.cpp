#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgdr_out_packer_tb.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

#if !defined(TB_LANES) || !defined(TB_INLINE)
#error "TB_LANES and TB_INLINE must match the verilated parameters"
#endif

namespace {

constexpr unsigned kLanes = TB_LANES;
constexpr bool kInline = TB_INLINE != 0;
constexpr int kQueues = 16;
constexpr int kSlots = 32;
constexpr int kRingSlots = 32;
constexpr int kSlotLimit = 6;
constexpr uint64_t kTimeout = 400000;

enum Status : int {
  kOk = 0,
  kErrE = 4,
  kErrCbSeq = 7,
  kErrOutBus = 14,
  kErrHarqBus = 15,
  kFlushed = 16,
};

// TUSER fields of the output stream
constexpr int kUserQueue = 32;
constexpr int kUserStatus = 36;
constexpr int kUserCbCrc = 41;
constexpr int kUserTbCrc = 42;
constexpr int kUserChunkLast = 43;

struct Poly {
  unsigned width;
  uint32_t poly;
};
constexpr Poly kCrc24a{24, 0x864cfb};
constexpr Poly kCrc24b{24, 0x800063};
constexpr Poly kCrc16{16, 0x1021};

uint32_t crc_bitwise(const Poly& p, const std::vector<uint8_t>& bits, size_t begin, size_t count) {
  const uint32_t mask = (1u << p.width) - 1u;
  uint32_t reg = 0;
  for (size_t i = 0; i < count; ++i) {
    uint32_t fb = ((reg >> (p.width - 1)) & 1u) ^ bits[begin + i];
    reg = (reg << 1) & mask;
    if (fb) reg ^= p.poly;
  }
  return reg;
}

void append_crc(std::vector<uint8_t>& bits, size_t begin, const Poly& p) {
  uint32_t parity = crc_bitwise(p, bits, begin, bits.size() - begin);
  for (unsigned i = 0; i < p.width; ++i) bits.push_back(uint8_t((parity >> (p.width - 1 - i)) & 1u));
}

std::vector<int> lifting_sizes() {
  std::vector<int> sizes;
  for (int base : {2, 3, 5, 7, 9, 11, 13, 15}) {
    for (int zc = base; zc <= 384; zc *= 2) sizes.push_back(zc);
  }
  std::sort(sizes.begin(), sizes.end());
  return sizes;
}

// code-block segmentation of TS 38.212 section 5.2.2
struct Seg {
  bool valid = false;
  int a = 0, l = 0, c = 0, kprime = 0, zc = 0;
};

Seg segment(int bg, int a) {
  Seg s;
  s.a = a;
  s.l = a > 3824 ? 24 : 16;
  const int b = a + s.l;
  const int kcb = bg == 1 ? 8448 : 3840;
  int bprime = b;
  if (b <= kcb) {
    s.c = 1;
  } else {
    s.c = (b + kcb - 24 - 1) / (kcb - 24);
    bprime = b + 24 * s.c;
  }
  if (bprime % s.c != 0) return s;
  s.kprime = bprime / s.c;
  int kb = 22;
  if (bg == 2) kb = b > 640 ? 10 : b > 560 ? 9 : b > 192 ? 8 : 6;
  for (int zc : lifting_sizes()) {
    if (kb * zc >= s.kprime) {
      s.zc = zc;
      break;
    }
  }
  s.valid = s.zc != 0 && s.zc <= int(kLanes);
  return s;
}

struct Job {
  int queue = 0;
  int ring = 0;
  uint32_t tag = 0;
  int status = kOk;
  bool dispatched = true;
  int out_slot = 0;
  int zc = 0, kprime = 0, c = 1, index = 0, a = 0, l = 24;
  int proc = 0;
  uint64_t out_addr = 0;
  std::vector<uint8_t> bits;
  int engine = 0;
  uint64_t delay_done = 0, delay_rd = 0, delay_harq = 0;
  bool harq_error = false, harq_stored = false;
  int iterations = 1;
  bool converged = false;
  uint32_t cycles = 0;
  bool in_flush = false;
  bool wait_idle = false;
  bool hold_harq = false;

  // progress
  bool registered = false, done_sent = false, rd_started = false, rd_finished = false, harq_sent = false;
  uint64_t t_reg = 0;
  bool completed = false, slot_freed = false;
  uint64_t t_cpl = 0;

  // expectations
  int exp_status = kOk;
  bool exp_cb_ok = false, exp_tb_ok = false, exp_tb_last = false;
  bool exp_chunk = false;
  uint64_t exp_addr = 0;
  std::vector<uint8_t> exp_bytes;
  bool exp_tb_event = false, exp_tb_event_ok = false;

  // observed
  bool chunk_seen = false, out_done_seen = false, out_error = false;
  uint64_t t_out_done = 0;
};

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;

  void expect(bool ok, const std::string& what, uint64_t cycle) {
    ++checks;
    if (ok) return;
    if (mismatches < 30) std::printf("mismatch at cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
    ++mismatches;
  }
};

template <size_t N>
void set_bit(VlWide<N>& w, size_t pos, bool v) {
  if (v) {
    w[pos / 32] |= 1u << (pos % 32);
  } else {
    w[pos / 32] &= ~(1u << (pos % 32));
  }
}

template <size_t N>
bool get_bit(const VlWide<N>& w, size_t pos) {
  return (w[pos / 32] >> (pos % 32)) & 1u;
}

class Bench {
 public:
  Bench(Vgdr_out_packer_tb* top, uint64_t seed) : top_(top), rng_(seed) {}

  Stats stats;

  // transport block of one queue; corrupt flips a decoded bit of that block
  // skip leaves one code block out, as when its descriptor was dropped
  void add_tb(int queue, int bg, int a, int corrupt, int proc, int skip = -1) {
    Seg s = segment(bg, a);
    if (!s.valid) {
      std::printf("testbench error: invalid segmentation bg %d a %d\n", bg, a);
      std::exit(2);
    }
    std::vector<uint8_t> tb(static_cast<size_t>(a), 0);
    for (auto& b : tb) b = uint8_t(rng_() & 1u);
    append_crc(tb, 0, s.l == 16 ? kCrc16 : kCrc24a);
    const int payload = s.c > 1 ? s.kprime - 24 : s.kprime;
    const uint64_t addr = 0xa5a5000000000000ull + uint64_t(next_region_++) * 0x10000ull;
    for (int k = 0; k < s.c; ++k) {
      Job j;
      j.queue = queue;
      j.tag = uint32_t(rng_());
      j.zc = s.zc;
      j.kprime = s.kprime;
      j.c = s.c;
      j.index = k;
      j.a = a;
      j.l = s.l;
      j.proc = proc;
      j.out_addr = addr;
      j.bits.assign(tb.begin() + long(k) * payload, tb.begin() + long(k + 1) * payload);
      if (s.c > 1) append_crc(j.bits, 0, kCrc24b);
      if (k == corrupt) j.bits[rng_() % j.bits.size()] ^= 1u;
      j.engine = int(rng_() % 2);
      j.delay_done = 20 + rng_() % 500;
      j.delay_rd = 20 + rng_() % 500;
      j.delay_harq = 10 + rng_() % 500;
      j.harq_stored = rng_() % 2;
      j.iterations = 1 + int(rng_() % 31);
      j.converged = rng_() % 2;
      j.cycles = uint32_t(rng_() & 0xfffffu);
      if (k == skip) continue;
      jobs_.push_back(j);
      program_[queue].push_back(int(jobs_.size()) - 1);
    }
  }

  Job& last_job() { return jobs_.back(); }
  Job& job_at(int queue, int back) { return jobs_[size_t(program_[queue][program_[queue].size() - 1 - back])]; }

  // a narrow build decodes lifting sizes up to its lane count only, which
  // leaves single code blocks of a few hundred bytes
  int random_a(int bg, int max_c, bool force_multi) {
    const bool narrow = kLanes < 384;
    if (narrow) {
      force_multi = false;
      max_c = 1;
    }
    const int single_max = bg == 1 ? (narrow ? 22 * int(kLanes) - 40 : 8400) : (narrow ? 10 * int(kLanes) - 40 : 3800);
    for (;;) {
      int a;
      if (bg == 1) {
        a = force_multi ? 8425 + int(rng_() % (8424u * unsigned(max_c - 1))) : 24 + int(rng_() % unsigned(single_max));
      } else {
        a = force_multi ? 3825 + int(rng_() % (3816u * unsigned(max_c - 1))) : 24 + int(rng_() % unsigned(single_max));
      }
      Seg s = segment(bg, a);
      if (s.valid && s.c <= max_c && (!force_multi || s.c > 1)) return a;
    }
  }

  void build_program() {
    // reverse completion over both engines, last block failing its crc
    for (int rep = 0; rep < 3; ++rep) {
      const int a = random_a(1, 3, true);
      const int c = segment(1, a).c;
      add_tb(0, 1, a, c - 1, 3);
      for (int k = 0; k < c; ++k) {
        Job& j = job_at(0, c - 1 - k);
        j.engine = k % 2;
        j.delay_done = 100 + uint64_t(c - k) * 400;
        j.delay_rd = j.delay_done + 30;
        j.delay_harq = 50 + uint64_t(c - k) * 300;
      }
      add_tb(0, 1, random_a(1, 4, true), -1, 4);
      add_tb(0, 2, random_a(2, 3, true), -1, 5);
    }

    // crc16 transport blocks, one code block each
    for (int rep = 0; rep < 12; ++rep) {
      const int bg = 1 + int(rng_() % 2);
      const int a = random_a(bg, 1, false);
      add_tb(5, bg, a, rep % 4 == 3 ? 0 : -1, rep % 16);
    }

    // a head stalled on its harq done while another queue keeps completing
    add_tb(1, 1, random_a(1, 1, false), -1, 1);
    jobs_[size_t(program_[1].front())].hold_harq = true;
    add_tb(1, 2, random_a(2, 2, false), -1, 2);
    for (int rep = 0; rep < 6; ++rep) add_tb(2, 1 + rep % 2, random_a(1 + rep % 2, 2, rep % 3 == 0), -1, rep);

    // flushed queue, then normal traffic on the same queue
    {
      add_tb(3, 1, random_a(1, 3, true), -1, 6);
      add_tb(3, 2, random_a(2, 1, false), -1, 7);
      for (int idx : program_[3]) jobs_[size_t(idx)].in_flush = true;
      Job& undispatched = jobs_[size_t(program_[3].back())];
      undispatched.status = kFlushed;
      undispatched.dispatched = false;
      size_t first_after = program_[3].size();
      add_tb(3, 1, random_a(1, 3, true), -1, 6);
      jobs_[size_t(program_[3][first_after])].wait_idle = true;
    }

    // error blocks: a malformed middle block, a harq error, then clean blocks
    {
      int a = random_a(1, 3, true);
      while (kLanes >= 384 && segment(1, a).c < 3) a = random_a(1, 3, true);
      add_tb(4, 1, a, -1, 8);
      Job& middle = jobs_[size_t(program_[4][program_[4].size() > 1 ? 1 : 0])];
      middle.status = kErrCbSeq;
      middle.dispatched = false;
      size_t harq_tb = program_[4].size();
      add_tb(4, 1, random_a(1, 2, true), -1, 9);
      jobs_[size_t(program_[4][harq_tb])].harq_error = true;
      add_tb(4, 2, random_a(2, 1, false), -1, 10);
      if (kLanes >= 384) {
        int a3 = random_a(1, 3, true);
        while (segment(1, a3).c < 3) a3 = random_a(1, 3, true);
        add_tb(4, 1, a3, -1, 12, 1);
      }
      add_tb(4, 1, random_a(1, 2, true), -1, 11);
      jobs_[size_t(program_[4].back())].status = kErrE;
      jobs_[size_t(program_[4].back())].dispatched = false;
    }

    // random traffic on several queues
    for (int q = 6; q < 14; ++q) {
      for (int rep = 0; rep < 8; ++rep) {
        const int bg = 1 + int(rng_() % 2);
        const bool multi = rng_() % 2;
        const int a = random_a(bg, 4, multi);
        const int c = segment(bg, a).c;
        const int corrupt = (rng_() % 8 == 0) ? int(rng_() % unsigned(c)) : -1;
        size_t first = program_[q].size();
        add_tb(q, bg, a, corrupt, int(rng_() % 16));
        for (size_t i = first; i < program_[q].size(); ++i) {
          Job& j = jobs_[size_t(program_[q][i])];
          if (rng_() % 40 == 0) j.harq_error = true;
          if (rng_() % 40 == 0) {
            j.status = kErrE;
            j.dispatched = false;
          }
        }
      }
    }
  }

  // expected results, walked per queue in submission order
  void reference() {
    for (int q = 0; q < kQueues; ++q) {
      bool live = false;
      int next = 0;
      std::vector<uint8_t> stream;
      for (int idx : program_[q]) {
        Job& j = jobs_[size_t(idx)];
        int st = j.status;
        if (st == kOk && j.in_flush) st = kFlushed;
        if (st == kOk && j.harq_error) st = kErrHarqBus;
        j.exp_status = st;
        const bool ok = st == kOk;
        const bool start = j.index == 0;
        const bool last = j.index == j.c - 1;
        const bool ctx_live = start || (live && next == j.index);
        if (start) stream.clear();
        j.exp_tb_last = last;
        j.exp_cb_ok = false;
        j.exp_tb_ok = false;
        if (ok && ctx_live) {
          const size_t payload = size_t(j.c > 1 ? j.kprime - 24 : j.kprime);
          const size_t off = stream.size();
          stream.insert(stream.end(), j.bits.begin(), j.bits.begin() + long(payload));
          if (last) j.exp_tb_ok = crc_bitwise(j.l == 16 ? kCrc16 : kCrc24a, stream, 0, stream.size()) == 0;
          const size_t first_byte = off / 8;
          const size_t end_byte = last ? (size_t(j.a) + 7) / 8 : (off + payload) / 8;
          if (end_byte > first_byte) {
            j.exp_chunk = true;
            j.exp_addr = j.out_addr + first_byte;
            for (size_t byte = first_byte; byte < end_byte; ++byte) {
              uint8_t v = 0;
              for (size_t b = 0; b < 8; ++b) {
                size_t pos = byte * 8 + b;
                uint8_t bit = (pos < size_t(j.a) && pos < stream.size()) ? stream[pos] : 0;
                v = uint8_t(v | (bit << (7 - b)));
              }
              j.exp_bytes.push_back(v);
            }
          }
        }
        if (ok) {
          j.exp_cb_ok = j.c > 1 ? crc_bitwise(kCrc24b, j.bits, 0, j.bits.size()) == 0 : j.exp_tb_ok;
        }
        j.exp_tb_event = ctx_live && (!ok || last);
        j.exp_tb_event_ok = j.exp_tb_ok;
        if (j.exp_tb_event) tb_events_[q].push_back(idx);
        if (j.exp_chunk) chunk_order_[q].push_back(idx);
        live = ctx_live && ok && !last;
        next = j.index + 1;
      }
    }
  }

  // a run cut short by a reset checks what it saw and nothing at its end
  void run_until_reset(uint64_t cycles) {
    reset();
    for (now_ = 0; now_ < cycles; ++now_) {
      drive();
      top_->clk_i = 0;
      top_->eval();
      sample();
      top_->clk_i = 1;
      top_->eval();
    }
    size_t open = 0;
    for (int q = 0; q < kQueues; ++q) open += open_[q].size();
    stats.expect(open > 0, "reset lands in mid traffic", now_);
  }

  void run() {
    reset();
    for (now_ = 0; now_ < kTimeout; ++now_) {
      drive();
      top_->clk_i = 0;
      top_->eval();
      sample();
      top_->clk_i = 1;
      top_->eval();
      if (finished()) break;
    }
    for (int i = 0; i < 50; ++i) {
      drive_idle();
      top_->clk_i = 0;
      top_->eval();
      sample();
      top_->clk_i = 1;
      top_->eval();
      ++now_;
    }
    final_checks();
  }

 private:
  Vgdr_out_packer_tb* top_;
  std::mt19937_64 rng_;
  uint64_t now_ = 0;
  int next_region_ = 0;
  std::vector<Job> jobs_;
  std::vector<int> program_[kQueues];
  size_t next_reg_[kQueues] = {};
  int ring_[kQueues] = {};
  std::deque<int> open_[kQueues];
  std::deque<int> tb_events_[kQueues];
  std::deque<int> chunk_order_[kQueues];
  std::map<int, int> by_jid_;
  bool slot_busy_[kSlots] = {};
  int slot_owner_[kSlots] = {};
  int slots_held_[kQueues] = {};

  int reg_pending_ = -1;
  int harq_pending_ = -1;
  int rd_job_[2] = {-1, -1};
  int rd_col_[2] = {0, 0};
  bool rd_hold_[2] = {false, false};

  int cur_chunk_ = -1;
  std::map<uint64_t, uint8_t> cur_bytes_;
  std::deque<int> axis_order_;
  int axis_job_ = -1;
  std::vector<uint8_t> axis_bytes_;
  struct Ack {
    uint64_t time;
    int job;
    bool error;
  };
  std::deque<Ack> acks_;
  bool stall_phase_ = false;
  bool first_cycle_ = false;

  static int jid(int queue, int slot) { return queue * kRingSlots + slot; }

  void tick_reset_cycle() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
  }

  void reset() {
    drive_idle();
    top_->rst_ni = 0;
    for (int i = 0; i < 5; ++i) tick_reset_cycle();
    top_->rst_ni = 1;
    first_cycle_ = true;
  }

  void drive_idle() {
    top_->register_valid_i = 0;
    top_->done_valid_i = 0;
    top_->rd_valid_i = 0;
    top_->harq_done_valid_i = 0;
    top_->harq_tb_ready_i = 1;
    top_->out_ready_i = 1;
    top_->m_axis_tready_i = 1;
    top_->cpl_ready_i = 1;
    top_->out_done_valid_i = 0;
    top_->out_done_error_i = 0;
    // noise in the unused fields holds while a registration waits, as the source holds its payload
    if (reg_pending_ < 0) top_->noise_i = uint32_t(rng_());
    uint32_t flush = 0;
    for (int q = 0; q < kQueues; ++q) flush |= uint32_t(flush_active(q)) << q;
    top_->flush_active_i = flush;
  }

  bool flush_active(int q) const {
    for (int idx : program_[q]) {
      const Job& j = jobs_[size_t(idx)];
      if (j.in_flush && !j.completed) return true;
    }
    return false;
  }

  bool queue_idle(int q) const { return open_[q].empty(); }

  bool can_register(int q) const {
    if (next_reg_[q] >= program_[q].size()) return false;
    const Job& j = jobs_[size_t(program_[q][next_reg_[q]])];
    if (open_[q].size() >= size_t(kRingSlots)) return false;
    if (j.wait_idle && (!queue_idle(q) || flush_active(q))) return false;
    if (j.dispatched) {
      if (slots_held_[q] >= kSlotLimit) return false;
      bool any = false;
      for (bool b : slot_busy_) any = any || !b;
      if (!any) return false;
    }
    return true;
  }

  void drive() {
    drive_idle();

    // registration
    if (reg_pending_ < 0) {
      std::vector<int> ready;
      for (int q = 0; q < kQueues; ++q) {
        if (can_register(q)) ready.push_back(q);
      }
      // a registration waits in the first cycle after every reset
      if (!ready.empty() && (first_cycle_ || rng_() % 3 != 0)) {
        const int q = ready[rng_() % ready.size()];
        const int idx = program_[q][next_reg_[q]++];
        Job& j = jobs_[size_t(idx)];
        j.ring = ring_[q]++;
        if (j.dispatched) {
          std::vector<int> free;
          for (int s = 0; s < kSlots; ++s) {
            if (!slot_busy_[s]) free.push_back(s);
          }
          j.out_slot = free[rng_() % free.size()];
          slot_busy_[j.out_slot] = true;
          slot_owner_[j.out_slot] = idx;
          ++slots_held_[q];
        } else {
          j.out_slot = int(rng_() % kSlots);
        }
        reg_pending_ = idx;
      }
    }
    first_cycle_ = false;
    if (reg_pending_ >= 0) {
      const Job& j = jobs_[size_t(reg_pending_)];
      top_->register_valid_i = 1;
      top_->reg_queue_i = uint32_t(j.queue);
      top_->reg_slot_i = uint32_t(j.ring % kRingSlots);
      top_->reg_tag_i = j.tag;
      top_->reg_status_i = uint32_t(j.status);
      top_->reg_out_slot_i = uint32_t(j.out_slot);
      top_->reg_zc_i = uint32_t(j.zc);
      top_->reg_kprime_i = uint32_t(j.kprime);
      top_->reg_cb_count_i = uint32_t(j.c);
      top_->reg_cb_index_i = uint32_t(j.index);
      top_->reg_tbs_i = uint32_t(j.a);
      top_->reg_tb_crc16_i = j.l == 16;
      top_->reg_harq_proc_i = uint32_t(j.proc);
      top_->reg_out_addr_i = j.out_addr;
    }

    // engine done pulses, one per engine per cycle
    uint32_t done_valid = 0;
    for (int e = 0; e < 2; ++e) {
      int pick = -1;
      for (size_t i = 0; i < jobs_.size(); ++i) {
        const Job& j = jobs_[i];
        if (j.registered && j.dispatched && !j.done_sent && j.engine == e && now_ >= j.t_reg + j.delay_done) {
          if (pick < 0 || j.t_reg + j.delay_done < jobs_[size_t(pick)].t_reg + jobs_[size_t(pick)].delay_done) {
            pick = int(i);
          }
        }
      }
      if (pick >= 0) {
        Job& j = jobs_[size_t(pick)];
        done_valid |= 1u << e;
        set_field(top_->done_slot_i, e, 5, uint32_t(j.out_slot));
        set_field(top_->done_iterations_i, e, 5, uint32_t(j.iterations));
        set_field(top_->done_cycles_i, e, 20, j.cycles);
        if (j.converged) {
          top_->done_converged_i |= 1u << e;
        } else {
          top_->done_converged_i &= ~(1u << e);
        }
        j.done_sent = true;
      }
    }
    top_->done_valid_i = done_valid;

    // readout, one job at a time per engine, columns in order
    uint32_t rd_valid = 0;
    uint32_t rd_last = 0;
    for (int e = 0; e < 2; ++e) {
      if (rd_job_[e] < 0) {
        int pick = -1;
        for (size_t i = 0; i < jobs_.size(); ++i) {
          const Job& j = jobs_[i];
          if (j.registered && j.dispatched && !j.rd_started && j.engine == e && now_ >= j.t_reg + j.delay_rd) {
            if (pick < 0 || j.t_reg + j.delay_rd < jobs_[size_t(pick)].t_reg + jobs_[size_t(pick)].delay_rd) {
              pick = int(i);
            }
          }
        }
        if (pick >= 0) {
          rd_job_[e] = pick;
          rd_col_[e] = 0;
          jobs_[size_t(pick)].rd_started = true;
        }
      }
      if (rd_job_[e] >= 0) {
        const Job& j = jobs_[size_t(rd_job_[e])];
        if (!rd_hold_[e]) rd_hold_[e] = rng_() % 5 != 0;
        if (rd_hold_[e]) {
          rd_valid |= 1u << e;
          const int cols = (j.kprime + j.zc - 1) / j.zc;
          set_field(top_->rd_slot_i, e, 5, uint32_t(j.out_slot));
          set_field(top_->rd_col_i, e, 7, uint32_t(rd_col_[e]));
          if (rd_col_[e] == cols - 1) rd_last |= 1u << e;
          for (unsigned lane = 0; lane < kLanes; ++lane) {
            const size_t pos = size_t(rd_col_[e]) * size_t(j.zc) + lane;
            // filler positions and lanes above zc carry noise
            bool v = (lane < unsigned(j.zc) && pos < j.bits.size()) ? j.bits[pos] != 0 : (rng_() & 1u) != 0;
            set_bit(top_->rd_bits_i, size_t(e) * kLanes + lane, v);
          }
        }
      }
    }
    top_->rd_valid_i = rd_valid;
    top_->rd_last_i = rd_last;

    // harq dones, any order
    if (harq_pending_ < 0 && rng_() % 2 == 0) {
      int pick = -1;
      for (size_t i = 0; i < jobs_.size(); ++i) {
        const Job& j = jobs_[i];
        if (!j.registered || !j.dispatched || j.harq_sent || now_ < j.t_reg + j.delay_harq) continue;
        if (j.hold_harq && !stall_released()) continue;
        if (pick < 0 || rng_() % 3 == 0) pick = int(i);
      }
      if (pick >= 0) {
        harq_pending_ = pick;
        jobs_[size_t(pick)].harq_sent = true;
        if (jobs_[size_t(pick)].hold_harq) stall_phase_ = false;
      }
    }
    if (harq_pending_ >= 0) {
      const Job& j = jobs_[size_t(harq_pending_)];
      top_->harq_done_valid_i = 1;
      top_->harq_done_queue_i = uint32_t(j.queue);
      top_->harq_done_slot_i = uint32_t(j.ring % kRingSlots);
      top_->harq_done_error_i = j.harq_error;
      top_->harq_done_stored_i = j.harq_stored && !j.harq_error;
    }

    // backpressure
    const bool stall_burst = (now_ / 512) % 5 == 3;
    top_->out_ready_i = stall_burst ? (rng_() % 8 == 0) : (rng_() % 4 != 0);
    top_->m_axis_tready_i = stall_burst ? (rng_() % 8 == 0) : (rng_() % 4 != 0);
    top_->cpl_ready_i = rng_() % 5 != 0;
    top_->harq_tb_ready_i = rng_() % 4 != 0;

    // write acknowledgements of the look-aside build, in chunk order
    if (!kInline && !acks_.empty() && now_ >= acks_.front().time) {
      top_->out_done_valid_i = 1;
      top_->out_done_error_i = acks_.front().error;
      Job& j = jobs_[size_t(acks_.front().job)];
      j.out_done_seen = true;
      j.t_out_done = now_;
      j.out_error = acks_.front().error;
      acks_.pop_front();
    }
  }

  // the stalled head of queue 1 gets its harq done only after queue 2 finished
  bool stall_released() const {
    for (int idx : program_[2]) {
      if (!jobs_[size_t(idx)].completed) return false;
    }
    return true;
  }

  template <typename T>
  static void set_field(T& word, int index, int width, uint32_t value) {
    const uint64_t mask = ((uint64_t(1) << width) - 1u) << (index * width);
    word = T((uint64_t(word) & ~mask) | ((uint64_t(value) << (index * width)) & mask));
  }

  void sample() {
    // registration
    if (top_->register_valid_i && top_->register_ready_o) {
      Job& j = jobs_[size_t(reg_pending_)];
      j.registered = true;
      j.t_reg = now_;
      open_[j.queue].push_back(reg_pending_);
      by_jid_[jid(j.queue, j.ring % kRingSlots)] = reg_pending_;
      reg_pending_ = -1;
    }

    // readout columns
    for (int e = 0; e < 2; ++e) {
      if (((top_->rd_valid_i >> e) & 1u) && ((top_->rd_ready_o >> e) & 1u)) {
        Job& j = jobs_[size_t(rd_job_[e])];
        const int cols = (j.kprime + j.zc - 1) / j.zc;
        rd_hold_[e] = false;
        if (++rd_col_[e] == cols) {
          j.rd_finished = true;
          rd_job_[e] = -1;
        }
      }
    }

    if (top_->harq_done_valid_i && top_->harq_done_ready_o) harq_pending_ = -1;

    // packer beats
    if (top_->out_valid_o && top_->out_ready_o) check_beat();
    if (kInline && top_->m_axis_tvalid_o && top_->m_axis_tready_i) check_axis();

    if (top_->cpl_valid_o && top_->cpl_ready_i) check_cpl();
    if (top_->harq_tb_valid_o && top_->harq_tb_ready_i) check_harq_tb();
    if (top_->slot_free_valid_o) check_slot_free();
  }

  void check_beat() {
    const int q = int(top_->out_queue_o);
    const int slot = int(top_->out_slot_o);
    auto it = by_jid_.find(jid(q, slot));
    stats.expect(it != by_jid_.end(), "beat for an unknown job", now_);
    if (it == by_jid_.end()) return;
    Job& j = jobs_[size_t(it->second)];
    if (cur_chunk_ < 0) {
      const bool in_order = !chunk_order_[q].empty() && chunk_order_[q].front() == it->second;
      stats.expect(in_order, "chunk of queue " + std::to_string(q) + " out of order or unexpected", now_);
      if (!chunk_order_[q].empty() && in_order) chunk_order_[q].pop_front();
      cur_chunk_ = it->second;
      cur_bytes_.clear();
      if (kInline) axis_order_.push_back(cur_chunk_);
    }
    stats.expect(cur_chunk_ == it->second, "beats of two chunks interleaved", now_);
    stats.expect(top_->out_tag_o == j.tag, "beat tag", now_);
    stats.expect(top_->out_status_o == kOk, "beat status", now_);
    stats.expect((top_->out_addr_o & 31u) == 0, "beat address alignment", now_);
    const uint32_t keep = top_->out_keep_o;
    stats.expect(keep != 0, "beat with no bytes", now_);
    for (int b = 0; b < 32; ++b) {
      if (!((keep >> b) & 1u)) continue;
      uint8_t v = 0;
      for (int i = 0; i < 8; ++i) v = uint8_t(v | (get_bit(top_->out_data_o, size_t(b) * 8 + size_t(i)) << i));
      const uint64_t addr = top_->out_addr_o + uint64_t(b);
      stats.expect(cur_bytes_.count(addr) == 0, "byte written twice in a chunk", now_);
      cur_bytes_[addr] = v;
    }
    if (top_->out_chunk_last_o) {
      bool same = cur_bytes_.size() == j.exp_bytes.size();
      if (same) {
        size_t i = 0;
        for (const auto& kv : cur_bytes_) {
          if (kv.first != j.exp_addr + i || kv.second != j.exp_bytes[i]) same = false;
          ++i;
        }
      }
      stats.expect(same, "chunk bytes of queue " + std::to_string(q) + " block " + std::to_string(j.index) +
                             " (" + std::to_string(cur_bytes_.size()) + " bytes, expected " +
                             std::to_string(j.exp_bytes.size()) + ")",
                   now_);
      stats.expect(top_->out_cb_crc_ok_o == j.exp_cb_ok, "beat cb_crc_ok", now_);
      stats.expect(top_->out_tb_last_o == j.exp_tb_last, "beat tb_last", now_);
      stats.expect(top_->out_tb_crc_ok_o == (j.exp_tb_last && j.exp_tb_ok), "beat tb_crc_ok", now_);
      j.chunk_seen = true;
      if (!kInline) {
        const uint64_t base = acks_.empty() ? now_ : std::max(now_, acks_.back().time);
        acks_.push_back({base + 1 + rng_() % 40, cur_chunk_, rng_() % 20 == 0});
      }
      cur_chunk_ = -1;
    } else {
      stats.expect(!top_->out_tb_last_o, "tb_last on a body beat", now_);
    }
  }

  void check_axis() {
    if (axis_job_ < 0) {
      stats.expect(!axis_order_.empty(), "stream beat without a chunk", now_);
      if (axis_order_.empty()) return;
      axis_job_ = axis_order_.front();
      axis_order_.pop_front();
      axis_bytes_.clear();
    }
    Job& j = jobs_[size_t(axis_job_)];
    const uint32_t keep = top_->m_axis_tkeep_o;
    const uint64_t user = top_->m_axis_tuser_o;
    const bool chunk_last = (user >> kUserChunkLast) & 1u;
    int count = 0;
    while (count < 32 && ((keep >> count) & 1u)) ++count;
    stats.expect(count > 0 && (count == 32 || (keep >> count) == 0), "tkeep not low contiguous", now_);
    stats.expect(chunk_last || count == 32, "tkeep partial before chunk end", now_);
    const uint32_t tag = uint32_t(user);
    const uint32_t queue = uint32_t(user >> kUserQueue) & 0xfu;
    const uint32_t status = uint32_t(user >> kUserStatus) & 0x1fu;
    stats.expect((user >> (kUserChunkLast + 1)) == 0, "tuser spare bits", now_);
    stats.expect(tag == j.tag && int(queue) == j.queue && status == kOk, "tuser tag, queue or status", now_);
    for (int b = 0; b < count; ++b) {
      uint8_t v = 0;
      for (int i = 0; i < 8; ++i) v = uint8_t(v | (get_bit(top_->m_axis_tdata_o, size_t(b) * 8 + size_t(i)) << i));
      axis_bytes_.push_back(v);
    }
    if (chunk_last) {
      stats.expect(axis_bytes_ == j.exp_bytes, "stream chunk bytes", now_);
      stats.expect(bool(top_->m_axis_tlast_o) == j.exp_tb_last, "tlast", now_);
      stats.expect(bool((user >> kUserCbCrc) & 1u) == j.exp_cb_ok, "tuser cb_crc_ok", now_);
      stats.expect(bool((user >> kUserTbCrc) & 1u) == (j.exp_tb_last && j.exp_tb_ok), "tuser tb_crc_ok", now_);
      j.out_done_seen = true;
      j.t_out_done = now_;
      axis_job_ = -1;
    } else {
      stats.expect(!top_->m_axis_tlast_o, "tlast before chunk end", now_);
    }
  }

  void check_cpl() {
    const int q = int(top_->cpl_queue_o);
    stats.expect(!open_[q].empty(), "completion on a queue with no job", now_);
    if (open_[q].empty()) return;
    const int idx = open_[q].front();
    open_[q].pop_front();
    Job& j = jobs_[size_t(idx)];
    const std::string where = "completion of queue " + std::to_string(q) + " ring " + std::to_string(j.ring);
    int status = j.exp_status;
    if (j.exp_chunk && j.out_error) status = kErrOutBus;
    stats.expect(top_->cpl_tag_o == j.tag, where + " tag", now_);
    stats.expect(int(top_->cpl_status_o) == status,
                 where + " status " + std::to_string(top_->cpl_status_o) + " expected " + std::to_string(status), now_);
    stats.expect(top_->cpl_cb_crc_ok_o == j.exp_cb_ok, where + " cb_crc_ok", now_);
    stats.expect(top_->cpl_tb_crc_ok_o == (j.exp_tb_last && j.exp_tb_ok), where + " tb_crc_ok", now_);
    stats.expect(top_->cpl_tb_last_o == j.exp_tb_last, where + " tb_last", now_);
    stats.expect(top_->cpl_ring_index_o == 0, where + " ring index left to the queue manager", now_);
    if (j.dispatched) {
      stats.expect(top_->cpl_harq_stored_o == (j.harq_stored && !j.harq_error), where + " harq_stored", now_);
      stats.expect(int(top_->cpl_iterations_o) == j.iterations, where + " iterations", now_);
      stats.expect(bool(top_->cpl_converged_o) == j.converged, where + " converged", now_);
      stats.expect(top_->cpl_cycles_o == j.cycles, where + " cycles", now_);
      stats.expect(j.done_sent && j.rd_finished && j.harq_sent, where + " before all its events", now_);
    } else {
      stats.expect(top_->cpl_harq_stored_o == 0 && top_->cpl_iterations_o == 0, where + " undecoded fields", now_);
    }
    stats.expect(j.exp_chunk == j.chunk_seen, where + " output presence", now_);
    if (j.exp_chunk) stats.expect(j.out_done_seen && j.t_out_done < now_, where + " before its acknowledgement", now_);
    j.completed = true;
    j.t_cpl = now_;
    by_jid_.erase(jid(q, j.ring % kRingSlots));
  }

  void check_harq_tb() {
    const int q = int(top_->harq_tb_queue_o);
    stats.expect(!tb_events_[q].empty(), "unexpected harq transport-block end", now_);
    if (tb_events_[q].empty()) return;
    const Job& j = jobs_[size_t(tb_events_[q].front())];
    tb_events_[q].pop_front();
    stats.expect(j.completed, "harq transport-block end before its completion", now_);
    stats.expect(int(top_->harq_tb_slot_o) == j.ring % kRingSlots, "harq transport-block end jid", now_);
    stats.expect(int(top_->harq_tb_proc_o) == j.proc, "harq transport-block end process", now_);
    stats.expect(bool(top_->harq_tb_crc_ok_o) == j.exp_tb_event_ok, "harq transport-block end crc_ok", now_);
  }

  void check_slot_free() {
    const int s = int(top_->slot_free_o);
    const bool ok = slot_busy_[s] && jobs_[size_t(slot_owner_[s])].completed && !jobs_[size_t(slot_owner_[s])].slot_freed;
    stats.expect(ok, "slot " + std::to_string(s) + " returned while not held by a completed job", now_);
    if (!slot_busy_[s]) return;
    Job& j = jobs_[size_t(slot_owner_[s])];
    j.slot_freed = true;
    slot_busy_[s] = false;
    --slots_held_[j.queue];
  }

  bool finished() const {
    for (const Job& j : jobs_) {
      if (!j.completed || (j.dispatched && !j.slot_freed)) return false;
    }
    for (int q = 0; q < kQueues; ++q) {
      if (!tb_events_[q].empty()) return false;
    }
    return true;
  }

  void final_checks() {
    size_t done = 0, chunks = 0, failed_tb = 0, passed_tb = 0;
    for (const Job& j : jobs_) {
      if (j.completed) ++done;
      if (j.chunk_seen) ++chunks;
      if (j.exp_tb_last && j.exp_status == kOk) (j.exp_tb_ok ? passed_tb : failed_tb)++;
    }
    stats.expect(done == jobs_.size(), "jobs left incomplete: " + std::to_string(jobs_.size() - done), now_);
    for (int q = 0; q < kQueues; ++q) {
      stats.expect(tb_events_[q].empty(), "harq transport-block ends missing on queue " + std::to_string(q), now_);
      stats.expect(chunk_order_[q].empty(), "chunks missing on queue " + std::to_string(q), now_);
    }
    for (int s = 0; s < kSlots; ++s) stats.expect(!slot_busy_[s], "slot never returned", now_);
    stats.expect(passed_tb > 0 && failed_tb > 0, "both crc outcomes exercised", now_);
    std::printf("%zu jobs, %zu chunks, %zu transport blocks passed, %zu failed, %llu cycles\n", jobs_.size(), chunks,
                passed_tb, failed_tb, (unsigned long long)now_);
  }

 public:
  void prepare() {
    build_program();
    reference();
    stall_phase_ = true;
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  auto top = std::make_unique<Vgdr_out_packer_tb>(ctx.get());

  // traffic cut by a reset, then a full program on the same instance
  Bench interrupted(top.get(), 0x5eedu + (kInline ? 1u : 0u));
  interrupted.prepare();
  interrupted.run_until_reset(1500);
  Bench bench(top.get(), 0x0c7a11u + (kInline ? 1u : 0u));
  bench.prepare();
  bench.run();
  top->final();
  gdr_write_coverage(top->contextp());

  const uint64_t checks = interrupted.stats.checks + bench.stats.checks;
  const uint64_t mismatches = interrupted.stats.mismatches + bench.stats.mismatches;
  std::printf("unit-out_packer (%s, %u lanes): %llu checks, %llu mismatches\n", kInline ? "IN" : "LA", kLanes,
              (unsigned long long)checks, (unsigned long long)mismatches);
  return (mismatches == 0 && checks > 0) ? 0 : 1;
}
