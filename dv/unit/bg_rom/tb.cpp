#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <memory>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vgdr_bg_tables_tb.h"
#include "verilated.h"
#include "../../coverage/gdr_coverage.h"

namespace {

constexpr unsigned kSets = 8;
constexpr unsigned kMaxCols = 68;
constexpr unsigned kEdgeSpan = 512;

struct Edge {
  unsigned col;
  unsigned shift[kSets];
};

struct Graph {
  unsigned rows;
  unsigned cols;
  std::vector<std::vector<Edge>> row_edges;
};

struct Stats {
  uint64_t checks = 0;
  uint64_t mismatches = 0;

  void expect(bool ok, const char* what, unsigned bg, unsigned index, unsigned got, unsigned want) {
    ++checks;
    if (ok) return;
    if (mismatches < 10) std::printf("BG%u %s %u: got %u, expected %u\n", bg + 1, what, index, got, want);
    ++mismatches;
  }
};

// CSV copy of TS 38.212 tables 5.3.2-2 and 5.3.2-3: two title lines, then
// row;column;V for set 0..7, with the row given on its first entry only
bool load(const std::string& path, Graph& graph) {
  std::ifstream in(path);
  if (!in) {
    std::printf("cannot open %s\n", path.c_str());
    return false;
  }
  std::string line;
  for (int i = 0; i < 2; ++i) std::getline(in, line);
  int row = -1;
  while (std::getline(in, line)) {
    std::vector<std::string> fields;
    std::stringstream stream(line);
    std::string field;
    while (std::getline(stream, field, ';')) fields.push_back(field);
    if (fields.size() < 2 + kSets) continue;
    if (fields[0].find_first_not_of(" \r") != std::string::npos) row = std::stoi(fields[0]);
    if (row < 0) return false;
    if (graph.row_edges.size() <= unsigned(row)) graph.row_edges.resize(unsigned(row) + 1);
    Edge edge{};
    edge.col = unsigned(std::stoi(fields[1]));
    for (unsigned s = 0; s < kSets; ++s) edge.shift[s] = unsigned(std::stoi(fields[2 + s]));
    graph.row_edges[unsigned(row)].push_back(edge);
  }
  for (auto& edges : graph.row_edges) {
    std::sort(edges.begin(), edges.end(), [](const Edge& a, const Edge& b) { return a.col < b.col; });
  }
  if (graph.row_edges.size() != graph.rows) {
    std::printf("%s: %zu rows, expected %u\n", path.c_str(), graph.row_edges.size(), graph.rows);
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  if (argc < 3) {
    std::printf("usage: %s bg1.csv bg2.csv\n", argv[0]);
    std::printf("unit-bg_rom: 0 checks, 1 mismatches\n");
    return 1;
  }
  Graph graphs[2] = {{46, 68, {}}, {42, 52, {}}};
  if (!load(argv[1], graphs[0]) || !load(argv[2], graphs[1])) {
    std::printf("unit-bg_rom: 0 checks, 1 mismatches\n");
    return 1;
  }

  auto dut = std::make_unique<Vgdr_bg_tables_tb>(context.get());
  Stats stats;

  for (unsigned bg = 0; bg < 2; ++bg) {
    const Graph& graph = graphs[bg];
    std::vector<Edge> edges;
    std::vector<unsigned> col_degree(kMaxCols, 0);
    for (const auto& row : graph.row_edges) {
      for (const auto& edge : row) {
        edges.push_back(edge);
        ++col_degree[edge.col];
      }
    }
    dut->bg_i = bg;

    // every edge and set index, and nothing past the last edge
    for (unsigned ils = 0; ils < kSets; ++ils) {
      dut->ils_i = ils;
      for (unsigned e = 0; e < kEdgeSpan; ++e) {
        dut->edge_i = e;
        dut->eval();
        unsigned col = e < edges.size() ? edges[e].col : 0;
        unsigned shift = e < edges.size() ? edges[e].shift[ils] : 0;
        stats.expect(dut->col_o == col, "column of edge", bg, e, dut->col_o, col);
        stats.expect(dut->shift_o == shift, "shift of edge", bg, e, dut->shift_o, shift);
      }
    }

    // row tables
    unsigned first = 0;
    for (unsigned row = 0; row <= graph.rows; ++row) {
      dut->index_i = row;
      dut->eval();
      stats.expect(dut->circulants_o == first, "circulants of layers", bg, row, dut->circulants_o, first);
      if (row == graph.rows) break;
      unsigned degree = unsigned(graph.row_edges[row].size());
      stats.expect(dut->row_degree_o == degree, "degree of row", bg, row, dut->row_degree_o, degree);
      stats.expect(dut->row_first_edge_o == first, "first edge of row", bg, row, dut->row_first_edge_o, first);
      first += degree;
    }
    for (unsigned col = 0; col < kMaxCols; ++col) {
      dut->index_i = col;
      dut->eval();
      stats.expect(dut->col_degree_o == col_degree[col], "degree of column", bg, col, dut->col_degree_o,
                   col_degree[col]);
    }

    // layer order is a permutation of the rows
    std::set<unsigned> seen;
    for (unsigned position = 0; position < graph.rows; ++position) {
      dut->index_i = position;
      dut->eval();
      unsigned layer = dut->layer_o;
      bool fresh = layer < graph.rows && seen.insert(layer).second;
      stats.expect(fresh, "layer order repeats or overflows at position", bg, position, layer, graph.rows);
    }
  }

  // lifting sizes a * 2^j up to 384 and their set index
  std::vector<unsigned> sizes;
  std::vector<int> set_of(512, -1);
  const unsigned bases[kSets] = {2, 3, 5, 7, 9, 11, 13, 15};
  for (unsigned ils = 0; ils < kSets; ++ils) {
    for (unsigned zc = bases[ils]; zc <= 384; zc *= 2) {
      sizes.push_back(zc);
      set_of[zc] = int(ils);
    }
  }
  std::sort(sizes.begin(), sizes.end());
  stats.expect(sizes.size() == 51, "lifting size count", 0, 0, unsigned(sizes.size()), 51);
  for (unsigned index = 0; index < sizes.size(); ++index) {
    dut->index_i = index;
    dut->eval();
    stats.expect(dut->lifting_size_o == sizes[index], "lifting size", 0, index, dut->lifting_size_o, sizes[index]);
  }
  for (unsigned zc = 0; zc < 512; ++zc) {
    dut->zc_i = zc;
    dut->eval();
    unsigned valid = (dut->zc_info_o >> 3) & 1u;
    unsigned ils = dut->zc_info_o & 7u;
    stats.expect(valid == (set_of[zc] >= 0), "zc valid", 0, zc, valid, set_of[zc] >= 0);
    if (set_of[zc] >= 0) stats.expect(ils == unsigned(set_of[zc]), "zc set index", 0, zc, ils, unsigned(set_of[zc]));
  }

  dut->final();
  gdr_write_coverage(dut->contextp());
  std::printf("unit-bg_rom: %llu checks, %llu mismatches\n", (unsigned long long)stats.checks,
              (unsigned long long)stats.mismatches);
  return stats.checks == 0 || stats.mismatches != 0 ? 1 : 0;
}
