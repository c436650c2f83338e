#pragma once

#include <vector>

namespace gdr {

// Constant layer order of each graph, typed in from the layer-order table
// of the documentation. The self-test compares it with that table.
inline std::vector<int> specified_layer_order(int bg) {
  if (bg == 1) {
    return {
        0, 7, 16, 30, 31, 38, 39, 42, 43, 44, 45, 17,
        27, 32, 33, 34, 35, 36, 37, 40, 41, 24, 25, 26,
        18, 20, 21, 22, 19, 11, 9, 10, 15, 14, 23, 28,
        29, 13, 12, 8, 1, 6, 4, 5, 2, 3};
  }
  return {
        0, 7, 27, 30, 8, 37, 41, 11, 20, 21, 12, 18,
        17, 36, 38, 10, 40, 9, 25, 1, 22, 23, 24, 26,
        19, 14, 32, 3, 4, 6, 13, 33, 16, 29, 31, 15,
        28, 34, 35, 39, 2, 5};
}

}  // namespace gdr
