#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vgdr_job_parser.h"
#include "gdr_basegraph.h"
#include "gdr_ratematch.h"
#include "gdr_segment.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

#if !defined(TB_LANES) || !defined(TB_INLINE)
#error "TB_LANES and TB_INLINE must match the verilated parameters"
#endif

namespace {

constexpr int kLanes = TB_LANES;
constexpr bool kInline = TB_INLINE != 0;
constexpr int kQueues = 16;

enum Status {
  kOk = 0,
  kErrBg = 1,
  kErrZc = 2,
  kErrQm = 3,
  kErrE = 4,
  kErrNcb = 5,
  kErrFiller = 6,
  kErrCbSeq = 7,
  kErrIter = 8,
  kErrDescBus = 12,
  kErrAddr = 17,
};

// packed struct layout, fields in declaration order (first is most significant)
struct Layout {
  std::vector<std::pair<std::string, int>> fields;
  int total() const {
    int bits = 0;
    for (const auto& f : fields) bits += f.second;
    return bits;
  }
  int lsb(const std::string& name) const {
    int pos = total();
    for (const auto& f : fields) {
      pos -= f.second;
      if (f.first == name) return pos;
    }
    std::fprintf(stderr, "no field %s\n", name.c_str());
    std::exit(2);
  }
  int width(const std::string& name) const {
    for (const auto& f : fields)
      if (f.first == name) return f.second;
    std::exit(2);
  }
};

const Layout kDescLayout{{{"tag", 32}, {"bg", 1}, {"zc", 9}, {"rv", 2}, {"qm", 4},
                          {"e", 17}, {"ncb", 15}, {"filler", 14}, {"tbs", 21},
                          {"cb_count", 8}, {"cb_index", 8}, {"harq_proc", 4}, {"ndi", 1},
                          {"harq_en", 1}, {"et_en", 1}, {"iter_limit", 5}, {"generation", 8},
                          {"llr_addr", 64}, {"out_addr", 64}}};

const Layout kJobLayout{{{"jid", 9}, {"tag", 32}, {"status", 5}, {"bg", 1}, {"zc", 9},
                         {"ils", 3}, {"qm", 4}, {"rv", 2}, {"e", 17}, {"ncb", 15},
                         {"k0", 15}, {"filler_start", 15}, {"filler", 14}, {"kprime", 14},
                         {"tx_cols", 7}, {"cb_pages", 4}, {"beats", 13}, {"cb_count", 8},
                         {"cb_index", 8}, {"tbs", 21}, {"tb_crc16", 1}, {"harq_proc", 4},
                         {"ndi", 1}, {"harq_en", 1}, {"et_en", 1}, {"iter_limit", 5},
                         {"estimate", 20}, {"fe_estimate", 20}, {"generation", 8},
                         {"llr_addr", 64}, {"out_addr", 64}}};

const Layout kCfgLayout{{{"enable", 1}, {"weight", 8}, {"harq_quota", 14}, {"pool_share", 10},
                         {"slot_limit", 6}, {"iter_cap", 5}, {"desc_ring_log2", 5},
                         {"cpl_ring_log2", 5}, {"desc_base", 64}, {"cpl_base", 64},
                         {"irq_count", 8}, {"irq_timer", 16}}};

template <typename W>
void put_bits(W& words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int pos = lsb + i;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> i) & 1u)
      words[pos / 32] |= mask;
    else
      words[pos / 32] &= ~mask;
  }
}

template <typename W>
uint64_t get_bits(const W& words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int pos = lsb + i;
    value |= static_cast<uint64_t>((words[pos / 32] >> (pos % 32)) & 1u) << i;
  }
  return value;
}

struct Desc {
  uint32_t tag = 0;
  int bg = 1;
  int zc = 0;
  int rv = 0;
  int qm = 2;
  int e = 0;
  int ncb = 0;
  int filler = 0;
  int tbs = 0;
  int cb_count = 1;
  int cb_index = 0;
  int harq_proc = 0;
  int ndi = 0;
  int harq_en = 0;
  int et_en = 0;
  int iter_limit = 8;
  int generation = 0;
  uint64_t llr_addr = 0;
  uint64_t out_addr = 0;
};

struct QueueCfg {
  int pool_share = 32;
  int iter_cap = 31;
};

struct Expected {
  int queue = 0;
  int slot = 0;
  Desc desc;
  int status = kOk;
  int ils = 0;
  int k0 = 0;
  int filler_start = 0;
  int kprime = 0;
  int tx_cols = 0;
  int cb_pages = 0;
  int beats = 0;
  int tb_crc16 = 0;
  int iter_limit = 0;
  int estimate = 0;
  int fe_estimate = 0;
  std::string label;
};

struct SeqState {
  bool active = false;
  int next = 0;
  int tbs = 0;
  int count = 0;
};

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;

  void expect(bool ok, const std::string& what) {
    ++checks;
    if (ok) return;
    if (mismatches < 20) std::printf("mismatch: %s\n", what.c_str());
    ++mismatches;
  }
};

// reference checks, in the documented order
class RefParser {
 public:
  SeqState seq[kQueues];
  QueueCfg cfg[kQueues];

  Expected parse(int queue, int slot, const Desc& d, bool bus_error, bool flushing) {
    Expected x;
    x.queue = queue;
    x.slot = slot;
    x.desc = d;
    if (flushing) seq[queue].active = false;
    const int kb = d.bg == 1 ? 22 : 10;
    const int nb = d.bg == 1 ? 68 : 52;
    const int iter_eff = std::min(d.iter_limit, cfg[queue].iter_cap);
    x.iter_limit = iter_eff;

    // sequence fit is decided before the status, since it changes state
    SeqState& s = seq[queue];
    bool fit = d.cb_index == 0 ||
               (s.active && s.next == d.cb_index && s.tbs == d.tbs && s.count == d.cb_count);
    if (!bus_error && fit && !flushing) {
      if (d.cb_index == 0) {
        s.tbs = d.tbs;
        s.count = d.cb_count;
      }
      s.next = (d.cb_index + 1) & 0xff;
      s.active = d.cb_index + 1 < d.cb_count;
    }

    gdr::Segmentation seg = gdr::segment(d.bg, d.tbs);
    const int kcb = d.bg == 1 ? 8448 : 3840;
    const long long b = d.tbs + (d.tbs > 3824 ? 24 : 16);
    const long long c_needed = b <= kcb ? 1 : (b + (kcb - 24) - 1) / (kcb - 24);
    const bool a_ok = d.tbs > 0 && d.tbs % 8 == 0;
    const bool seg_ok = a_ok && seg.valid && seg.c == d.cb_count && seg.zc == d.zc &&
                        seg.f == d.filler;
    const int e_span = d.ncb - d.filler;

    if (bus_error) {
      x.status = kErrDescBus;
    } else if (!gdr::is_lifting_size(d.zc) || d.zc > kLanes) {
      x.status = kErrZc;
    } else if (!(d.qm == 1 || d.qm == 2 || d.qm == 4 || d.qm == 6 || d.qm == 8)) {
      x.status = kErrQm;
    } else if (a_ok && c_needed > 255) {
      x.status = kErrBg;
    } else if (!seg_ok) {
      x.status = kErrFiller;
    } else if (d.ncb < (kb + 2) * d.zc || d.ncb > (nb - 2) * d.zc) {
      x.status = kErrNcb;
    } else if (d.e <= 0 || d.e % d.qm != 0 || d.e > 131064 || e_span <= 0 ||
               static_cast<long long>(d.e) > 32LL * e_span ||
               static_cast<long long>(d.e) > 2048LL * cfg[queue].pool_share) {
      x.status = kErrE;
    } else if (!fit) {
      x.status = kErrCbSeq;
    } else if (iter_eff == 0) {
      x.status = kErrIter;
    } else if (!kInline && ((d.llr_addr % 32) != 0 || (d.out_addr % 32) != 0)) {
      x.status = kErrAddr;
    } else {
      x.status = kOk;
    }
    if (x.status != kOk) return x;

    // derived fields from the model
    gdr::CbGeometry geom;
    geom.bg = d.bg;
    geom.zc = d.zc;
    geom.ils = gdr::lifting_set_index(d.zc);
    geom.ncb = d.ncb;
    geom.filler = d.filler;
    x.ils = geom.ils;
    x.k0 = gdr::k0(d.bg, d.rv, d.ncb, d.zc);
    x.kprime = seg.kprime;
    x.filler_start = seg.kprime - 2 * d.zc;
    std::vector<int> walk = gdr::selection_walk(geom, x.k0, d.e);
    int highest = *std::max_element(walk.begin(), walk.end());
    x.tx_cols = gdr::active_columns(geom, highest);
    x.cb_pages = (d.ncb + 2687) / 2688;
    x.beats = (d.e + 31) / 32;
    x.tb_crc16 = d.tbs <= 3824 ? 1 : 0;
    int circulants = gdr::base_graph(d.bg).edges_in_rows(x.tx_cols - kb);
    x.estimate = iter_eff * ((circulants * 148 + 127) / 128);
    x.fe_estimate = x.beats + x.tx_cols;
    return x;
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* ctx) : top_(new Vgdr_job_parser(ctx)), rng_(12345) {}

  int run();

 private:
  std::unique_ptr<Vgdr_job_parser> top_;
  std::mt19937_64 rng_;
  RefParser ref_;
  Stats stats_;
  std::deque<std::pair<Desc, std::pair<int, bool>>> stimulus_;  // desc, queue, bus error
  std::deque<std::string> labels_;
  std::deque<Expected> expected_;
  uint64_t cycle_ = 0;
  int slot_[kQueues] = {};
  int status_seen_[32] = {};
  int ready_pct_ = 70;
  int valid_pct_ = 80;
  uint32_t flush_mask_ = 0;

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(int pct) { return rand_int(0, 99) < pct; }

  void push(const Desc& d, int queue, bool bus_error, const std::string& label) {
    stimulus_.push_back({d, {queue, bus_error}});
    labels_.push_back(label);
  }

  Desc valid_desc(int bg, int tbs, int qm, int rv);
  void directed();
  void random_traffic(int count);
  void drive_cfg();
  void tick();
  void check_job();
  void run_until_drained(uint64_t limit);
};

Desc Bench::valid_desc(int bg, int tbs, int qm, int rv) {
  Desc d;
  gdr::Segmentation seg = gdr::segment(bg, tbs);
  // smaller builds cannot take every size, so shrink the block until it fits
  while (!seg.valid || seg.zc > kLanes || seg.c > 255) {
    tbs = std::max(8, (tbs / 2) & ~7);
    seg = gdr::segment(bg, tbs);
  }
  d.bg = bg;
  d.tbs = tbs;
  d.zc = seg.zc;
  d.cb_count = seg.c;
  d.filler = seg.f;
  d.qm = qm;
  d.rv = rv;
  const int kb = bg == 1 ? 22 : 10;
  const int nb = bg == 1 ? 68 : 52;
  int lo = (kb + 2) * d.zc;
  int hi = (nb - 2) * d.zc;
  d.ncb = chance(50) ? hi : rand_int(lo, hi);
  int span = d.ncb - d.filler;
  int e_max = std::min({131064, 32 * span, 2048 * 32});
  int e = rand_int(1, std::max(1, std::min(e_max, chance(70) ? span * 2 : e_max)));
  e -= e % qm;
  if (e == 0) e = qm;
  d.e = e;
  d.tag = static_cast<uint32_t>(rng_());
  d.harq_proc = rand_int(0, 15);
  d.ndi = rand_int(0, 1);
  d.harq_en = rand_int(0, 1);
  d.et_en = rand_int(0, 1);
  d.iter_limit = rand_int(1, 31);
  d.generation = rand_int(0, 255);
  d.llr_addr = (rng_() & ~0x1fULL);
  d.out_addr = (rng_() & ~0x1fULL);
  return d;
}

void Bench::directed() {
  const int queue = 1;
  auto ok = [&](int bg, int tbs, const std::string& label) {
    Desc d = valid_desc(bg, tbs, 2, 0);
    d.e = std::min(d.e, 4096);
    d.e -= d.e % 2;
    push(d, queue, false, label);
    return d;
  };
  auto single = [&](Desc d, const std::string& label) { push(d, queue, false, label); };

  // a plain valid block on every rv and qm
  for (int bg = 1; bg <= 2; bg++) {
    for (int rv = 0; rv < 4; rv++) {
      for (int qm : {1, 2, 4, 6, 8}) {
        Desc d = valid_desc(bg, bg == 1 ? 4000 : 1000, qm, rv);
        single(d, "valid rv/qm");
      }
    }
  }

  // bus error wins over everything
  {
    Desc d = valid_desc(1, 4000, 2, 0);
    d.zc = 17;
    d.qm = 3;
    push(d, queue, true, "bus error");
  }

  // lifting sizes, both sides of LANES, and values that are not lifting sizes
  for (int zc : {0, 1, 2, 17, 19, 96, 104, 383, 384, 385, 511}) {
    Desc d = valid_desc(2, 24, 2, 0);
    d.zc = zc;
    single(d, "zc " + std::to_string(zc));
  }
  for (int zc : gdr::lifting_sizes()) {
    // the smallest tbs whose segmentation picks this zc, on BG1
    for (int tbs = 8; tbs <= 8424; tbs += 8) {
      gdr::Segmentation seg = gdr::segment(1, tbs);
      if (seg.valid && seg.zc == zc) {
        single(valid_desc(1, tbs, 2, 3), "zc boundary BG1");
        break;
      }
    }
  }

  // qm
  for (int qm = 0; qm < 16; qm++) {
    Desc d = valid_desc(1, 2000, 1, 0);
    d.qm = qm;
    d.e = 480;
    single(d, "qm " + std::to_string(qm));
  }

  // transport block size
  for (int tbs : {0, 1, 4, 7, 8, 9, 12, 15, 16, 3816, 3824, 3832, 3840}) {
    Desc d = valid_desc(1, std::max(8, tbs & ~7), 2, 0);
    d.tbs = tbs;
    single(d, "tbs " + std::to_string(tbs));
  }

  // segmentation thresholds: crc length, Kcb and the BG2 Kb steps
  for (int bg = 1; bg <= 2; bg++) {
    for (int tbs : {168, 176, 184, 192, 200, 536, 544, 552, 560, 616, 624, 632, 640, 648, 3800,
                    3816, 3824, 3832, 3840, 8416, 8424, 8432, 8440, 16848, 16856, 25264, 25272,
                    100000, 1277992}) {
      gdr::Segmentation seg = gdr::segment(bg, tbs);
      if (!seg.valid || seg.zc > kLanes || seg.c > 255) continue;
      ok(bg, tbs, "segment " + std::to_string(tbs));
      // every field off by one
      Desc d = valid_desc(bg, tbs, 2, 1);
      Desc m = d;
      m.cb_count = d.cb_count + 1;
      single(m, "C plus one");
      m = d;
      m.cb_count = d.cb_count - 1;
      single(m, "C minus one");
      m = d;
      m.filler = d.filler + 1;
      single(m, "F plus one");
      if (d.filler > 0) {
        m = d;
        m.filler = d.filler - 1;
        single(m, "F minus one");
      }
      m = d;
      m.tbs = d.tbs + 8;
      single(m, "A plus eight");
      m = d;
      m.tbs = d.tbs - 8;
      single(m, "A minus eight");
      for (int zc : gdr::lifting_sizes()) {
        if (zc == d.zc) continue;
        if (std::abs(zc - d.zc) > d.zc / 2 + 2) continue;
        m = d;
        m.zc = zc;
        m.filler = (bg == 1 ? 22 : 10) * zc - seg.kprime;
        if (m.filler < 0) m.filler = 0;
        m.ncb = (bg == 1 ? 66 : 50) * zc;
        single(m, "neighbour zc");
      }
    }
  }

  // base-graph limit: BG2 blocks that need 255 and 256 code blocks
  for (int needed : {255, 256}) {
    int tbs = ((needed - 1) * 3816 - 24 + 8) & ~7;
    Desc d = valid_desc(2, 3000, 2, 0);
    d.tbs = tbs;
    d.zc = 2;
    d.cb_count = 255;
    single(d, "BG2 code-block limit " + std::to_string(needed));
    d.tbs = (needed * 3816 - 24) & ~7;
    single(d, "BG2 code-block limit top " + std::to_string(needed));
  }

  // Ncb boundaries
  for (int bg = 1; bg <= 2; bg++) {
    Desc d = valid_desc(bg, bg == 1 ? 6000 : 900, 2, 2);
    const int kb = bg == 1 ? 22 : 10;
    const int nb = bg == 1 ? 68 : 52;
    d.e = 200;
    for (int ncb : {(kb + 2) * d.zc - 1, (kb + 2) * d.zc, (kb + 2) * d.zc + 1,
                    (nb - 2) * d.zc - 1, (nb - 2) * d.zc, (nb - 2) * d.zc + 1, 0}) {
      Desc m = d;
      m.ncb = ncb;
      single(m, "ncb " + std::to_string(ncb));
    }
  }

  // E boundaries, including the 32 copies limit and the pool share
  {
    Desc d = valid_desc(1, 8424, 2, 0);  // zc 384, filler 0
    d.ncb = 66 * 384;
    for (int e : {0, 1, 2, 3, 131062, 131064, 131066, 131070}) {
      Desc m = d;
      m.e = e;
      single(m, "e " + std::to_string(e));
    }
    Desc s = valid_desc(2, 200, 2, 0);  // a short span
    s.ncb = 12 * s.zc;
    int span = s.ncb - s.filler;
    for (int e : {32 * span - 2, 32 * span, 32 * span + 2}) {
      Desc m = s;
      m.e = e;
      single(m, "e span " + std::to_string(e));
    }
    for (int qm : {1, 2, 4, 6, 8}) {
      for (int e : {qm * 7, qm * 7 + 1, qm * 7 + 2, qm * 7 + 3, qm * 7 + 5}) {
        Desc m = d;
        m.qm = qm;
        m.e = e;
        single(m, "e mod qm");
      }
    }
    for (int e = 600; e < 700; e++) {
      Desc m = d;
      m.qm = 6;
      m.e = e;
      single(m, "e mod 6");
    }
  }

  // iteration limit against the cap (cap of queue 1 is set to 10 below)
  for (int limit : {0, 1, 9, 10, 11, 31}) {
    Desc d = valid_desc(2, 900, 2, 0);
    d.iter_limit = limit;
    single(d, "iter " + std::to_string(limit));
  }

  // address alignment
  for (int offset : {0, 1, 16, 31, 32}) {
    Desc d = valid_desc(2, 900, 2, 0);
    d.llr_addr = 0x100000 + offset;
    single(d, "llr addr");
    d = valid_desc(2, 900, 2, 0);
    d.out_addr = 0x200000 + offset;
    single(d, "out addr");
  }

  // precedence: two failing checks, the earlier one is reported
  {
    Desc d = valid_desc(1, 20000, 2, 0);
    Desc m = d;
    m.qm = 5;
    m.ncb = 1;
    single(m, "qm before ncb");
    m = d;
    m.filler += 1;
    m.e = 0;
    single(m, "filler before e");
    m = d;
    m.ncb = 0;
    m.e = 0;
    single(m, "ncb before e");
    m = d;
    m.e = 3;
    m.iter_limit = 0;
    single(m, "e before iter");
    m = d;
    m.iter_limit = 0;
    m.llr_addr = 1;
    single(m, "iter before addr");
  }

  // code-block sequences on queue 2
  auto tb_blocks = [&](int bg, int tbs) {
    std::vector<Desc> blocks;
    Desc base = valid_desc(bg, tbs, 2, 0);
    for (int k = 0; k < base.cb_count; k++) {
      Desc d = base;
      d.cb_index = k;
      d.tag = static_cast<uint32_t>(rng_());
      blocks.push_back(d);
    }
    return blocks;
  };
  auto blocks = tb_blocks(1, 30000);  // four code blocks where the build allows
  if (blocks.size() >= 4) {
    for (auto& d : blocks) push(d, 2, false, "sequence in order");
    push(blocks[1], 2, false, "index 1 after the last block");
    for (auto& d : blocks) push(d, 2, false, "sequence again");
    push(blocks[0], 2, false, "restart");
    push(blocks[2], 2, false, "skip index 1");
    push(blocks[1], 2, false, "index 1 after a skip");
    Desc bad = blocks[2];
    bad.e = 0;
    push(bad, 2, false, "index 2 with bad E still advances");
    push(blocks[3], 2, false, "index 3 follows");
    push(blocks[0], 2, false, "restart");
    Desc other = blocks[1];
    other.tbs += 8;
    push(other, 2, false, "index 1 of another TB");
    push(blocks[1], 2, false, "index 1 of this TB still expected");
    Desc count = blocks[2];
    count.cb_count = 5;
    push(count, 2, false, "index 2 with another C");
    push(blocks[2], 2, false, "index 2");
    push(blocks[0], 2, false, "restart before the end");
    push(blocks[1], 2, true, "index 1 with a bus error");
    push(blocks[1], 2, false, "index 1 after the bus error");
    auto others = tb_blocks(2, 12000);
    push(others[0], 3, false, "other queue");
    push(blocks[2], 2, false, "index 2 unaffected by another queue");
    push(others[1], 3, false, "other queue index 1");
  }
  {
    Desc one = valid_desc(2, 800, 2, 0);
    push(one, 4, false, "single block");
    one.cb_index = 1;
    push(one, 4, false, "index past C");
    one.cb_index = 0;
    push(one, 4, false, "single block again");
  }
}

void Bench::random_traffic(int count) {
  for (int i = 0; i < count; i++) {
    int queue = rand_int(0, kQueues - 1);
    int bg = rand_int(1, 2);
    int tbs = 8 * rand_int(1, chance(80) ? 1200 : 20000);
    gdr::Segmentation seg = gdr::segment(bg, tbs);
    if (!seg.valid || seg.zc > kLanes) {
      tbs = 8 * rand_int(1, 400);
    }
    Desc d = valid_desc(bg, tbs, std::vector<int>{1, 2, 4, 6, 8}[rand_int(0, 4)], rand_int(0, 3));
    d.cb_index = chance(60) ? 0 : rand_int(0, std::max(0, d.cb_count - 1));
    // a few random corruptions
    int pick = rand_int(0, 19);
    if (pick == 0) d.zc = rand_int(0, 511);
    if (pick == 1) d.qm = rand_int(0, 15);
    if (pick == 2) d.filler += rand_int(-2, 2);
    if (pick == 3) d.ncb += rand_int(-3, 3);
    if (pick == 4) d.e += rand_int(-3, 3);
    if (pick == 5) d.iter_limit = 0;
    if (pick == 6) d.llr_addr |= rand_int(0, 31);
    if (pick == 7) d.cb_count += rand_int(-1, 1);
    if (d.filler < 0) d.filler = 0;
    if (d.e < 0) d.e = 0;
    d.cb_count &= 0xff;
    push(d, queue, chance(2), "random");
  }
}

void Bench::drive_cfg() {
  for (int q = 0; q < kQueues; q++) {
    auto& w = top_->queue_cfg_i[q];
    for (int i = 0; i < 7; i++) w[i] = 0;
    put_bits(w, kCfgLayout.lsb("pool_share"), 10, ref_.cfg[q].pool_share);
    put_bits(w, kCfgLayout.lsb("iter_cap"), 5, ref_.cfg[q].iter_cap);
    put_bits(w, kCfgLayout.lsb("weight"), 8, 1);
    put_bits(w, kCfgLayout.lsb("enable"), 1, 1);
  }
}

void Bench::check_job() {
  if (expected_.empty()) {
    stats_.expect(false, "job with nothing expected");
    return;
  }
  Expected x = expected_.front();
  expected_.pop_front();
  const auto& w = top_->job_o;
  auto field = [&](const char* name) {
    return get_bits(w, kJobLayout.lsb(name), kJobLayout.width(name));
  };
  auto cmp = [&](const char* name, uint64_t want) {
    uint64_t got = field(name);
    char text[256];
    std::snprintf(text, sizeof text, "%s: %s got %llu want %llu (status %d, zc %d, tbs %d)",
                  x.label.c_str(), name, (unsigned long long)got, (unsigned long long)want,
                  x.status, x.desc.zc, x.desc.tbs);
    stats_.expect(got == want, text);
  };
  status_seen_[x.status]++;
  cmp("status", x.status);
  cmp("jid", (x.queue << 5) | x.slot);
  cmp("tag", x.desc.tag);
  cmp("cb_index", x.desc.cb_index);
  cmp("tbs", x.desc.tbs);
  if (x.status != kOk) return;
  cmp("bg", x.desc.bg == 1 ? 0 : 1);
  cmp("zc", x.desc.zc);
  cmp("ils", x.ils);
  cmp("qm", x.desc.qm);
  cmp("rv", x.desc.rv);
  cmp("e", x.desc.e);
  cmp("ncb", x.desc.ncb);
  cmp("k0", x.k0);
  cmp("filler_start", x.filler_start);
  cmp("filler", x.desc.filler);
  cmp("kprime", x.kprime);
  cmp("tx_cols", x.tx_cols);
  cmp("cb_pages", x.cb_pages);
  cmp("beats", x.beats);
  cmp("cb_count", x.desc.cb_count);
  cmp("tb_crc16", x.tb_crc16);
  cmp("harq_proc", x.desc.harq_proc);
  cmp("ndi", x.desc.ndi);
  cmp("harq_en", x.desc.harq_en);
  cmp("et_en", x.desc.et_en);
  cmp("iter_limit", x.iter_limit);
  cmp("estimate", x.estimate);
  cmp("fe_estimate", x.fe_estimate);
  cmp("generation", x.desc.generation);
  // the inline build clears the host addresses
  cmp("llr_addr", kInline ? 0 : x.desc.llr_addr);
  cmp("out_addr", kInline ? 0 : x.desc.out_addr);
}

void Bench::tick() {
  // inputs for this cycle
  bool offer = !stimulus_.empty() && chance(valid_pct_);
  top_->desc_valid_i = offer;
  if (offer) {
    const auto& item = stimulus_.front();
    const Desc& d = item.first;
    auto& w = top_->desc_i;
    for (int i = 0; i < 9; i++) w[i] = 0;
    put_bits(w, kDescLayout.lsb("tag"), 32, d.tag);
    put_bits(w, kDescLayout.lsb("bg"), 1, d.bg == 1 ? 0 : 1);
    put_bits(w, kDescLayout.lsb("zc"), 9, d.zc);
    put_bits(w, kDescLayout.lsb("rv"), 2, d.rv);
    put_bits(w, kDescLayout.lsb("qm"), 4, d.qm);
    put_bits(w, kDescLayout.lsb("e"), 17, d.e);
    put_bits(w, kDescLayout.lsb("ncb"), 15, d.ncb);
    put_bits(w, kDescLayout.lsb("filler"), 14, d.filler);
    put_bits(w, kDescLayout.lsb("tbs"), 21, d.tbs);
    put_bits(w, kDescLayout.lsb("cb_count"), 8, d.cb_count);
    put_bits(w, kDescLayout.lsb("cb_index"), 8, d.cb_index);
    put_bits(w, kDescLayout.lsb("harq_proc"), 4, d.harq_proc);
    put_bits(w, kDescLayout.lsb("ndi"), 1, d.ndi);
    put_bits(w, kDescLayout.lsb("harq_en"), 1, d.harq_en);
    put_bits(w, kDescLayout.lsb("et_en"), 1, d.et_en);
    put_bits(w, kDescLayout.lsb("iter_limit"), 5, d.iter_limit);
    put_bits(w, kDescLayout.lsb("generation"), 8, d.generation);
    put_bits(w, kDescLayout.lsb("llr_addr"), 64, d.llr_addr);
    put_bits(w, kDescLayout.lsb("out_addr"), 64, d.out_addr);
    top_->desc_jid_i = (item.second.first << 5) | slot_[item.second.first];
    top_->desc_error_i = item.second.second;
  } else {
    top_->desc_jid_i = static_cast<uint16_t>(rng_() & 0x1ff);
    top_->desc_error_i = rng_() & 1;
  }
  top_->job_ready_i = chance(ready_pct_);
  top_->flush_active_i = flush_mask_;
  drive_cfg();

  top_->clk_i = 0;
  top_->eval();

  // sample the handshakes before the edge
  bool accepted = offer && top_->desc_ready_o;
  bool delivered = top_->job_valid_o && top_->job_ready_i;
  if (delivered) check_job();
  if (accepted) {
    const auto& item = stimulus_.front();
    int queue = item.second.first;
    Expected x = ref_.parse(queue, slot_[queue], item.first, item.second.second,
                            (flush_mask_ >> queue) & 1u);
    x.label = labels_.front();
    expected_.push_back(x);
    slot_[queue] = (slot_[queue] + 1) & 31;
    stimulus_.pop_front();
    labels_.pop_front();
  }

  top_->clk_i = 1;
  top_->eval();
  cycle_++;
}

void Bench::run_until_drained(uint64_t limit) {
  uint64_t start = cycle_;
  while ((!stimulus_.empty() || !expected_.empty()) && cycle_ - start < limit) tick();
  stats_.expect(stimulus_.empty() && expected_.empty(), "pipeline drained");
}

int Bench::run() {
  // reset
  top_->rst_ni = 0;
  top_->clk_i = 0;
  top_->desc_valid_i = 0;
  top_->job_ready_i = 0;
  top_->flush_active_i = 0;
  drive_cfg();
  top_->eval();
  for (int i = 0; i < 4; i++) {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }
  top_->rst_ni = 1;
  top_->eval();

  // directed checks with the queue limits they need
  ref_.cfg[1].iter_cap = 10;
  ref_.cfg[1].pool_share = 1023;
  directed();
  run_until_drained(200000);

  // pool share boundary on queue 4
  ref_.cfg[4].pool_share = 3;
  for (int e : {6142, 6144, 6146}) {
    Desc d = valid_desc(1, 8424, 2, 0);
    d.e = e;
    push(d, 4, false, "pool share " + std::to_string(e));
  }
  ref_.cfg[5].pool_share = 0;
  push(valid_desc(2, 100, 2, 0), 5, false, "pool share zero");
  ref_.cfg[6].iter_cap = 0;
  push(valid_desc(2, 100, 2, 0), 6, false, "iteration cap zero");
  run_until_drained(10000);

  // a flush clears the sequence of its queue only
  {
    Desc base = valid_desc(1, 30000, 2, 0);
    for (int k = 0; k < 2; k++) {
      base.cb_index = k;
      push(base, 7, false, "before flush");
      push(base, 8, false, "other queue before flush");
    }
    run_until_drained(10000);
    flush_mask_ = 1u << 7;
    base.cb_index = 2;
    push(base, 7, false, "during flush");
    run_until_drained(10000);
    flush_mask_ = 0;
    push(base, 7, false, "after flush");
    push(base, 8, false, "other queue after flush");
    run_until_drained(10000);
  }

  // random traffic with random limits and full throughput phases
  for (int round = 0; round < 4; round++) {
    for (int q = 0; q < kQueues; q++) {
      ref_.cfg[q].pool_share = chance(80) ? 1023 : rand_int(1, 40);
      ref_.cfg[q].iter_cap = chance(80) ? 31 : rand_int(0, 31);
    }
    ready_pct_ = round == 3 ? 100 : 60;
    valid_pct_ = round == 3 ? 100 : 70;
    random_traffic(1500);
    run_until_drained(200000);
  }

  // one descriptor per cycle must be sustained
  {
    for (int i = 0; i < 200; i++) push(valid_desc(2, 800, 2, 0), 9, false, "throughput");
    ready_pct_ = 100;
    valid_pct_ = 100;
    uint64_t start = cycle_;
    run_until_drained(10000);
    uint64_t cycles = cycle_ - start;
    stats_.expect(cycles < 200 + 40, "200 descriptors in " + std::to_string(cycles) + " cycles");
  }

  top_->final();
  gdr_write_coverage(top_->contextp());
  int statuses = 0;
  for (int s = 0; s < 32; s++) statuses += status_seen_[s] ? 1 : 0;
  std::printf("statuses seen:");
  for (int s = 0; s < 32; s++)
    if (status_seen_[s]) std::printf(" %d:%d", s, status_seen_[s]);
  std::printf("\n");
  // every status the parser can give must have been exercised
  for (int s : {kOk, kErrBg, kErrZc, kErrQm, kErrE, kErrNcb, kErrFiller, kErrCbSeq, kErrIter,
                kErrDescBus}) {
    stats_.expect(status_seen_[s] > 0, "status " + std::to_string(s) + " exercised");
  }
  if (!kInline) stats_.expect(status_seen_[kErrAddr] > 0, "status 17 exercised");
  std::printf("unit-job_parser: %llu checks, %llu mismatches (LANES %d, INLINE %d)\n",
              (unsigned long long)stats_.checks, (unsigned long long)stats_.mismatches, kLanes,
              kInline ? 1 : 0);
  return (stats_.mismatches == 0 && stats_.checks > 0) ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  Bench bench(ctx.get());
  return bench.run();
}
