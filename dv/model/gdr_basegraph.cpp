#include "gdr_basegraph.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <memory>
#include <mutex>
#include <sstream>
#include <stdexcept>

#include "gdr_layer_order.h"

namespace gdr {

namespace {

const int kSetBase[kNumSets] = {2, 3, 5, 7, 9, 11, 13, 15};

std::vector<int> build_lifting_sizes() {
  std::vector<int> sizes;
  for (int base : kSetBase) {
    for (int zc = base; zc <= kLanesMax; zc *= 2) {
      sizes.push_back(zc);
    }
  }
  std::sort(sizes.begin(), sizes.end());
  return sizes;
}

std::string trim(const std::string& text) {
  size_t first = text.find_first_not_of(" \t\r\n");
  if (first == std::string::npos) {
    return "";
  }
  size_t last = text.find_last_not_of(" \t\r\n");
  return text.substr(first, last - first + 1);
}

std::vector<std::string> split(const std::string& line, char sep) {
  std::vector<std::string> fields;
  std::stringstream stream(line);
  std::string field;
  while (std::getline(stream, field, sep)) {
    fields.push_back(trim(field));
  }
  return fields;
}

std::string ask_python() {
  const char* command =
      "python3 -c \"import os, py3gpp.codes as c; "
      "print(os.path.dirname(c.__file__))\" 2>/dev/null";
  std::unique_ptr<FILE, int (*)(FILE*)> pipe(popen(command, "r"), pclose);
  if (!pipe) {
    return "";
  }
  char buffer[4096];
  std::string out;
  while (fgets(buffer, sizeof buffer, pipe.get()) != nullptr) {
    out += buffer;
  }
  return trim(out);
}

BaseGraph load_graph(int bg) {
  BaseGraph graph;
  graph.bg = bg;
  graph.rows = graph_rows(bg);
  graph.cols = graph_cols(bg);
  graph.kb = graph_kb(bg);
  graph.row_edges.resize(graph.rows);

  std::string path = csv_dir() + "/bg" + std::to_string(bg) + ".csv";
  std::ifstream file(path);
  if (!file) {
    throw std::runtime_error("cannot open base graph table " + path);
  }

  // two title lines, then one edge per line with the row number only on
  // the first edge of a row
  std::string line;
  int line_number = 0;
  int row = -1;
  while (std::getline(file, line)) {
    line_number++;
    if (line_number <= 2 || trim(line).empty()) {
      continue;
    }
    std::vector<std::string> fields = split(line, ';');
    if (fields.size() < 2 + kNumSets) {
      throw std::runtime_error(path + ": short line " +
                               std::to_string(line_number));
    }
    if (!fields[0].empty()) {
      row = std::stoi(fields[0]);
    }
    Edge edge;
    edge.col = std::stoi(fields[1]);
    for (int set = 0; set < kNumSets; set++) {
      edge.value[set] = std::stoi(fields[2 + set]);
    }
    if (row < 0 || row >= graph.rows || edge.col < 0 ||
        edge.col >= graph.cols) {
      throw std::runtime_error(path + ": bad entry at line " +
                               std::to_string(line_number));
    }
    graph.row_edges[row].push_back(edge);
  }

  for (auto& edges : graph.row_edges) {
    std::sort(edges.begin(), edges.end(),
              [](const Edge& a, const Edge& b) { return a.col < b.col; });
  }

  const int expected_edges = bg == 1 ? 316 : 197;
  if (graph.edges() != expected_edges) {
    throw std::runtime_error(path + ": expected " +
                             std::to_string(expected_edges) + " edges, read " +
                             std::to_string(graph.edges()));
  }

  graph.layer_order = specified_layer_order(bg);
  if (graph.layer_order.empty()) {
    for (int r = 0; r < graph.rows; r++) {
      graph.layer_order.push_back(r);
    }
  }
  return graph;
}

std::mutex graph_mutex;
std::unique_ptr<BaseGraph> graphs[2];

BaseGraph& mutable_graph(int bg) {
  if (bg != 1 && bg != 2) {
    throw std::invalid_argument("base graph must be 1 or 2");
  }
  std::lock_guard<std::mutex> lock(graph_mutex);
  if (!graphs[bg - 1]) {
    graphs[bg - 1] = std::make_unique<BaseGraph>(load_graph(bg));
  }
  return *graphs[bg - 1];
}

}  // namespace

int BaseGraph::edges() const {
  return edges_in_rows(rows);
}

int BaseGraph::edges_in_rows(int active_rows) const {
  int count = 0;
  for (int r = 0; r < active_rows && r < rows; r++) {
    count += static_cast<int>(row_edges[r].size());
  }
  return count;
}

std::string csv_dir() {
  const char* env = std::getenv("GDR_BG_CSV_DIR");
  if (env != nullptr && *env != '\0') {
    return env;
  }
  static std::once_flag once;
  static std::string found;
  std::call_once(once, [] { found = ask_python(); });
  if (found.empty()) {
    throw std::runtime_error(
        "py3gpp base graph tables not found (set GDR_BG_CSV_DIR)");
  }
  return found;
}

const BaseGraph& base_graph(int bg) {
  return mutable_graph(bg);
}

void set_layer_order(int bg, const std::vector<int>& order) {
  BaseGraph& graph = mutable_graph(bg);
  std::vector<int> sorted = order;
  std::sort(sorted.begin(), sorted.end());
  for (int r = 0; r < graph.rows; r++) {
    if (static_cast<int>(sorted.size()) != graph.rows || sorted[r] != r) {
      throw std::invalid_argument("layer order is not a permutation");
    }
  }
  std::lock_guard<std::mutex> lock(graph_mutex);
  graph.layer_order = order;
}

const std::vector<int>& lifting_sizes() {
  static const std::vector<int> sizes = build_lifting_sizes();
  return sizes;
}

int lifting_set_index(int zc) {
  for (int set = 0; set < kNumSets; set++) {
    for (int size = kSetBase[set]; size <= kLanesMax; size *= 2) {
      if (size == zc) {
        return set;
      }
    }
  }
  return -1;
}

bool is_lifting_size(int zc) {
  return lifting_set_index(zc) >= 0;
}

int graph_cols(int bg) {
  return bg == 1 ? 68 : 52;
}

int graph_rows(int bg) {
  return bg == 1 ? 46 : 42;
}

int graph_kb(int bg) {
  return bg == 1 ? 22 : 10;
}

}  // namespace gdr
