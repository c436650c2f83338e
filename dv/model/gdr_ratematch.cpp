#include "gdr_ratematch.h"

#include <algorithm>
#include <stdexcept>

#include "gdr_basegraph.h"
#include "gdr_ldpc.h"

namespace gdr {

int CbGeometry::kb() const {
  return graph_kb(bg);
}

int CbGeometry::n() const {
  return (graph_cols(bg) - 2) * zc;
}

int CbGeometry::k() const {
  return kb() * zc;
}

int CbGeometry::kprime() const {
  return k() - filler;
}

int CbGeometry::filler_start() const {
  return kprime() - 2 * zc;
}

int CbGeometry::filler_end() const {
  return k() - 2 * zc;
}

bool CbGeometry::is_filler(int position) const {
  return position >= filler_start() && position < filler_end();
}

int CbGeometry::transmitted_span() const {
  return ncb - filler;
}

int CbGeometry::pages() const {
  return (ncb + kHarqPageLlrs - 1) / kHarqPageLlrs;
}

int k0(int bg, int rv, int ncb, int zc) {
  static const int kBg1[4] = {0, 17, 33, 56};
  static const int kBg2[4] = {0, 13, 25, 43};
  if (rv < 0 || rv > 3) {
    throw std::invalid_argument("rv out of range");
  }
  const int n = (graph_cols(bg) - 2) * zc;
  const int factor = bg == 1 ? kBg1[rv] : kBg2[rv];
  const long long quotient = static_cast<long long>(factor) * ncb / n;
  return static_cast<int>(quotient) * zc;
}

std::vector<int> deinterleave(const std::vector<int>& r, int qm) {
  const size_t e = r.size();
  if (qm <= 0 || e % static_cast<size_t>(qm) != 0) {
    throw std::invalid_argument("e is not a multiple of qm");
  }
  const size_t symbols = e / static_cast<size_t>(qm);
  std::vector<int> out(e);
  for (size_t m = 0; m < symbols; m++) {
    for (size_t i = 0; i < static_cast<size_t>(qm); i++) {
      out[i * symbols + m] = r[i + m * qm];
    }
  }
  return out;
}

std::vector<int> selection_walk(const CbGeometry& geom, int k0_value,
                                int steps) {
  std::vector<int> walk;
  walk.reserve(steps);
  if (geom.transmitted_span() <= 0) {
    throw std::invalid_argument("empty circular buffer");
  }
  int position = k0_value;
  while (static_cast<int>(walk.size()) < steps) {
    if (!geom.is_filler(position)) {
      walk.push_back(position);
    }
    position++;
    if (position == geom.ncb) {
      position = 0;
    }
  }
  return walk;
}

Recovered rate_recover(const CbGeometry& geom, int rv, int qm,
                       const std::vector<int8_t>& llrs) {
  std::vector<int> reduced(llrs.size());
  for (size_t i = 0; i < llrs.size(); i++) {
    reduced[i] = sat6(llrs[i]);
  }
  const std::vector<int> e = deinterleave(reduced, qm);
  const std::vector<int> walk = selection_walk(
      geom, k0(geom.bg, rv, geom.ncb, geom.zc), static_cast<int>(e.size()));

  Recovered out;
  std::vector<int> sum(geom.ncb, 0);
  out.reached.assign(geom.ncb, 0);
  for (size_t k = 0; k < e.size(); k++) {
    sum[walk[k]] += e[k];
    out.reached[walk[k]] = 1;
    if (walk[k] > out.highest) {
      out.highest = walk[k];
    }
  }
  out.value.resize(geom.ncb);
  for (int j = 0; j < geom.ncb; j++) {
    out.value[j] = sat6(sum[j]);
  }
  return out;
}

void CbSoft::reset(int pages) {
  value.assign(static_cast<size_t>(pages) * kHarqPageLlrs, 0);
  written.assign(pages, 0);
}

bool CbSoft::page_written(int page) const {
  return page < static_cast<int>(written.size()) && written[page] != 0;
}

Combined combine(const CbGeometry& geom, const Recovered& fresh,
                 HarqAction action, const CbSoft* stored) {
  Combined out;
  out.value.assign(geom.ncb, 0);
  out.soft.assign(geom.ncb, 0);
  out.touched.assign(geom.pages(), 0);
  out.highest = fresh.highest;

  for (int j = 0; j < geom.ncb; j++) {
    if (fresh.reached[j]) {
      out.value[j] = fresh.value[j];
      out.soft[j] = 1;
      out.touched[j / kHarqPageLlrs] = 1;
    }
  }

  if (action != HarqAction::kCombine) {
    return out;
  }
  if (stored == nullptr) {
    throw std::invalid_argument("combine without stored soft bits");
  }
  for (int page = 0; page < geom.pages(); page++) {
    if (!stored->page_written(page)) {
      continue;
    }
    const int first = page * kHarqPageLlrs;
    const int last = std::min(first + kHarqPageLlrs, geom.ncb) - 1;
    for (int j = first; j <= last; j++) {
      out.value[j] = sat6(out.value[j] + stored->value[j]);
      out.soft[j] = 1;
    }
    if (last > out.highest) {
      out.highest = last;
    }
  }
  return out;
}

void write_back(const CbGeometry& geom, const Combined& combined,
                CbSoft& stored) {
  if (static_cast<int>(stored.written.size()) != geom.pages()) {
    throw std::invalid_argument("stored code block has the wrong page count");
  }
  for (int page = 0; page < geom.pages(); page++) {
    if (!combined.touched[page]) {
      continue;
    }
    const int first = page * kHarqPageLlrs;
    for (int offset = 0; offset < kHarqPageLlrs; offset++) {
      const int j = first + offset;
      int value = 0;
      if (j < geom.ncb && combined.soft[j] && !geom.is_filler(j)) {
        value = combined.value[j];
      }
      stored.value[j] = value;
    }
    stored.written[page] = 1;
  }
}

int active_columns(const CbGeometry& geom, int highest) {
  const int floor_cols = geom.kb() + 4;
  if (highest < 0) {
    return floor_cols;
  }
  const int col = (highest + 2 * geom.zc) / geom.zc;
  return std::max(col + 1, floor_cols);
}

int active_layers(const CbGeometry& geom, int highest) {
  return active_columns(geom, highest) - geom.kb();
}

DecodeInput initial_posterior(const CbGeometry& geom,
                              const Combined& combined, int iter_limit,
                              bool et_en) {
  DecodeInput input;
  input.bg = geom.bg;
  input.zc = geom.zc;
  input.ils = geom.ils;
  input.layers = active_layers(geom, combined.highest);
  input.iter_limit = iter_limit;
  input.et_en = et_en;

  const int cols = geom.kb() + input.layers;
  input.posterior.assign(static_cast<size_t>(cols) * geom.zc, 0);
  for (int b = 2 * geom.zc; b < cols * geom.zc; b++) {
    const int j = b - 2 * geom.zc;
    if (b >= geom.kprime() && b < geom.k()) {
      input.posterior[b] = kPostMax;
    } else if (j < geom.ncb) {
      input.posterior[b] = combined.value[j];
    }
  }
  return input;
}

}  // namespace gdr
