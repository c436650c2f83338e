#include "gdr_ldpc.h"

#include <algorithm>
#include <stdexcept>
#include <string>

#include "gdr_basegraph.h"

namespace gdr {

namespace {

struct LayerEdge {
  int col;
  int shift;
  int r_base;  // offset of this edge's lanes in the check-message store
};

void check_input(const DecodeInput& input, const BaseGraph& graph) {
  if (lifting_set_index(input.zc) < 0) {
    throw std::invalid_argument("zc " + std::to_string(input.zc) +
                                " is not a lifting size");
  }
  if (input.ils != lifting_set_index(input.zc)) {
    throw std::invalid_argument("ils does not match zc");
  }
  if (input.layers < 4 || input.layers > graph.rows) {
    throw std::invalid_argument("layers out of range");
  }
  if (input.iter_limit < 1 || input.iter_limit > 31) {
    throw std::invalid_argument("iteration limit out of range");
  }
  const size_t cols = static_cast<size_t>(graph.kb + input.layers);
  if (input.posterior.size() != cols * static_cast<size_t>(input.zc)) {
    throw std::invalid_argument("posterior size is not cols * zc");
  }
  for (int value : input.posterior) {
    if (value < -kPostMax || value > kPostMax) {
      throw std::invalid_argument("posterior value out of range");
    }
  }
}

}  // namespace

int active_cols(int bg, int layers) {
  return graph_kb(bg) + layers;
}

DecodeResult decode_cb(const DecodeInput& input) {
  if (input.bg != 1 && input.bg != 2) {
    throw std::invalid_argument("base graph must be 1 or 2");
  }
  const BaseGraph& graph = base_graph(input.bg);
  check_input(input, graph);

  const int zc = input.zc;
  const int cols = graph.kb + input.layers;

  // active rows in decode order
  std::vector<std::vector<LayerEdge>> layers;
  int r_size = 0;
  int max_degree = 0;
  for (int row : graph.layer_order) {
    if (row >= input.layers) {
      continue;
    }
    std::vector<LayerEdge> edges;
    for (const Edge& edge : graph.row_edges[row]) {
      edges.push_back({edge.col, edge.value[input.ils] % zc, r_size});
      r_size += zc;
    }
    max_degree = std::max(max_degree, static_cast<int>(edges.size()));
    layers.push_back(edges);
  }

  std::vector<int16_t> post(input.posterior.begin(), input.posterior.end());
  std::vector<int16_t> check(r_size, 0);
  const size_t layer_size = static_cast<size_t>(max_degree) * zc;
  std::vector<int16_t> p_buf(layer_size);
  std::vector<int16_t> q_buf(layer_size);
  std::vector<int16_t> updated(zc);
  std::vector<int16_t> min1(zc);
  std::vector<int16_t> min2(zc);
  std::vector<int16_t> min_idx(zc);
  std::vector<int16_t> sign_xor(zc);
  std::vector<int16_t> hard_xor(zc);

  const int num_layers = static_cast<int>(layers.size());
  int clean_count = 0;
  int iterations = input.iter_limit;
  bool stopped = false;

  // The lane loops run on rotated copies of the columns, so they are free
  // of index arithmetic and branches.
  for (int iter = 1; iter <= input.iter_limit && !stopped; iter++) {
    for (int layer = 0; layer < num_layers; layer++) {
      const std::vector<LayerEdge>& edges = layers[layer];
      const int degree = static_cast<int>(edges.size());
      std::fill(min1.begin(), min1.end(), kMagMax + 1);
      std::fill(min2.begin(), min2.end(), kMagMax + 1);
      std::fill(min_idx.begin(), min_idx.end(), 0);
      std::fill(sign_xor.begin(), sign_xor.end(), 0);
      std::fill(hard_xor.begin(), hard_xor.end(), 0);

      // read phase
      for (int k = 0; k < degree; k++) {
        const LayerEdge& edge = edges[k];
        const int16_t* column = &post[static_cast<size_t>(edge.col) * zc];
        int16_t* p = &p_buf[static_cast<size_t>(k) * zc];
        std::copy(column + edge.shift, column + zc, p);
        std::copy(column, column + edge.shift, p + (zc - edge.shift));

        const int16_t* r_prev = &check[edge.r_base];
        int16_t* q = &q_buf[static_cast<size_t>(k) * zc];
        for (int l = 0; l < zc; l++) {
          const int value = sat8(p[l] - r_prev[l]);
          const int mag = std::min(value < 0 ? -value : value, kMagMax);
          const int first = min1[l];
          q[l] = static_cast<int16_t>(value);
          min2[l] = static_cast<int16_t>(std::min<int>(min2[l],
                                                       std::max(first, mag)));
          min_idx[l] = static_cast<int16_t>(mag < first ? k : min_idx[l]);
          min1[l] = static_cast<int16_t>(std::min(first, mag));
          sign_xor[l] = static_cast<int16_t>(sign_xor[l] ^ (value < 0));
          hard_xor[l] = static_cast<int16_t>(hard_xor[l] ^ (p[l] < 0));
        }
      }

      int unclean = 0;
      for (int l = 0; l < zc; l++) {
        unclean |= hard_xor[l];
      }

      // write phase
      for (int k = 0; k < degree; k++) {
        const LayerEdge& edge = edges[k];
        const int16_t* p = &p_buf[static_cast<size_t>(k) * zc];
        const int16_t* q = &q_buf[static_cast<size_t>(k) * zc];
        int16_t* r_store = &check[edge.r_base];
        for (int l = 0; l < zc; l++) {
          const int chosen = min_idx[l] == k ? min2[l] : min1[l];
          const int mag = std::max(chosen - kMinSumOffset, 0);
          const int negative = sign_xor[l] ^ (q[l] < 0);
          const int r = negative ? -mag : mag;
          const int value = sat8(q[l] + r);
          unclean |= (value < 0) != (p[l] < 0);
          r_store[l] = static_cast<int16_t>(r);
          updated[l] = static_cast<int16_t>(value);
        }
        int16_t* column = &post[static_cast<size_t>(edge.col) * zc];
        std::copy(updated.begin(), updated.begin() + (zc - edge.shift),
                  column + edge.shift);
        std::copy(updated.begin() + (zc - edge.shift), updated.end(), column);
      }

      clean_count = unclean == 0 ? clean_count + 1 : 0;
      if (input.et_en && clean_count >= num_layers) {
        iterations = iter;
        stopped = true;
        break;
      }
    }
  }

  DecodeResult result;
  result.iterations = iterations;
  result.converged = clean_count >= num_layers;
  result.hard.resize(static_cast<size_t>(cols) * zc);
  for (size_t i = 0; i < result.hard.size(); i++) {
    result.hard[i] = post[i] < 0 ? 1 : 0;
  }
  return result;
}

}  // namespace gdr
