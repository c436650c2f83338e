#include "gdr_encoder.h"

#include <map>
#include <stdexcept>

#include "gdr_basegraph.h"

namespace gdr {

namespace {

// lane l of a check row sees bit (l + shift) mod zc of a column
void add_rotated(std::vector<uint8_t>& acc, const uint8_t* column, int shift,
                 int zc) {
  for (int l = 0; l < zc; l++) {
    acc[l] ^= column[(l + shift) % zc];
  }
}

// solve rot(x, shift) = acc for x
void unrotate(const std::vector<uint8_t>& acc, int shift, int zc,
              uint8_t* column) {
  for (int l = 0; l < zc; l++) {
    column[(l + shift) % zc] = acc[l];
  }
}

int shift_of(const BaseGraph& graph, int row, int col, int ils, int zc) {
  for (const Edge& edge : graph.row_edges[row]) {
    if (edge.col == col) {
      return edge.value[ils] % zc;
    }
  }
  throw std::logic_error("missing core edge");
}

}  // namespace

std::vector<uint8_t> ldpc_encode(int bg, int zc,
                                 const std::vector<uint8_t>& info) {
  const BaseGraph& graph = base_graph(bg);
  const int ils = lifting_set_index(zc);
  if (ils < 0) {
    throw std::invalid_argument("zc is not a lifting size");
  }
  const int kb = graph.kb;
  if (info.size() != static_cast<size_t>(kb) * zc) {
    throw std::invalid_argument("info size is not Kb zc");
  }
  std::vector<uint8_t> cw(static_cast<size_t>(graph.cols) * zc, 0);
  std::copy(info.begin(), info.end(), cw.begin());
  auto column = [&](int col) { return &cw[static_cast<size_t>(col) * zc]; };

  // first core parity from the sum of the four core rows, where every other
  // core parity column appears twice and cancels
  std::vector<uint8_t> acc(zc, 0);
  for (int row = 0; row < 4; row++) {
    for (const Edge& edge : graph.row_edges[row]) {
      if (edge.col < kb) {
        add_rotated(acc, column(edge.col), edge.value[ils] % zc, zc);
      }
    }
  }
  std::map<int, int> shift_count;
  for (int row = 0; row < 4; row++) {
    for (const Edge& edge : graph.row_edges[row]) {
      if (edge.col == kb) {
        shift_count[edge.value[ils] % zc]++;
      }
    }
  }
  int odd_shift = -1;
  for (const auto& entry : shift_count) {
    if (entry.second % 2 == 1) {
      odd_shift = entry.first;
    }
  }
  if (odd_shift < 0) {
    throw std::logic_error("core column has no odd shift");
  }
  unrotate(acc, odd_shift, zc, column(kb));

  // remaining core parity, one per row
  for (int row = 0; row < 3; row++) {
    std::fill(acc.begin(), acc.end(), 0);
    for (const Edge& edge : graph.row_edges[row]) {
      if (edge.col <= kb + row) {
        add_rotated(acc, column(edge.col), edge.value[ils] % zc, zc);
      }
    }
    const int target = kb + row + 1;
    unrotate(acc, shift_of(graph, row, target, ils, zc), zc, column(target));
  }

  // extension parity
  for (int row = 4; row < graph.rows; row++) {
    std::fill(acc.begin(), acc.end(), 0);
    for (const Edge& edge : graph.row_edges[row]) {
      if (edge.col < kb + 4) {
        add_rotated(acc, column(edge.col), edge.value[ils] % zc, zc);
      }
    }
    const int target = kb + row;
    unrotate(acc, shift_of(graph, row, target, ils, zc), zc, column(target));
  }
  return cw;
}

bool syndrome_ok(int bg, int zc, const std::vector<uint8_t>& codeword,
                 int rows) {
  const BaseGraph& graph = base_graph(bg);
  const int ils = lifting_set_index(zc);
  std::vector<uint8_t> acc(zc);
  for (int row = 0; row < rows && row < graph.rows; row++) {
    std::fill(acc.begin(), acc.end(), 0);
    for (const Edge& edge : graph.row_edges[row]) {
      if (static_cast<size_t>(edge.col + 1) * zc > codeword.size()) {
        return false;
      }
      add_rotated(acc, &codeword[static_cast<size_t>(edge.col) * zc],
                  edge.value[ils] % zc, zc);
    }
    for (int l = 0; l < zc; l++) {
      if (acc[l]) {
        return false;
      }
    }
  }
  return true;
}

}  // namespace gdr
