#pragma once

#include <array>
#include <string>
#include <vector>

namespace gdr {

constexpr int kNumSets = 8;
constexpr int kLanesMax = 384;

struct Edge {
  int col;
  std::array<int, kNumSets> value;
};

struct BaseGraph {
  int bg;
  int rows;
  int cols;
  int kb;
  std::vector<std::vector<Edge>> row_edges;  // per row, ascending column
  std::vector<int> layer_order;              // row numbers in decode order

  int edges() const;
  int edges_in_rows(int active_rows) const;
};

// The shift tables are read from py3gpp's bg1.csv and bg2.csv on first use.
// GDR_BG_CSV_DIR names their folder, otherwise the installed py3gpp is asked.
const BaseGraph& base_graph(int bg);

// Swaps the layer order of a graph, for example once the generated table is
// known. Throws unless the order is a permutation of the rows.
void set_layer_order(int bg, const std::vector<int>& order);

int lifting_set_index(int zc);  // -1 if not a lifting size
bool is_lifting_size(int zc);
const std::vector<int>& lifting_sizes();

int graph_cols(int bg);
int graph_rows(int bg);
int graph_kb(int bg);

std::string csv_dir();

}  // namespace gdr
