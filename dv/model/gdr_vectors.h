#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "gdr_descriptor.h"

namespace gdr {

// Vector files as written by scripts/gen_vectors.py
struct VecTransportBlock {
  uint32_t id = 0;
  int a = 0;
  int c = 0;
  int bg = 1;
  std::vector<uint8_t> payload;  // a bits, one per byte
};

struct VecJob {
  uint32_t tb_id = 0;
  int transmission = 0;
  double es_n0_db = 0.0;
  Descriptor desc;
  std::vector<int8_t> llrs;
};

struct VectorSet {
  uint64_t seed = 0;
  std::vector<VecTransportBlock> tbs;
  std::vector<VecJob> jobs;

  const VecTransportBlock& tb(uint32_t id) const;
};

// Both throw std::runtime_error on a malformed or unreadable file.
VectorSet read_vectors(const std::string& path);
void write_vectors(const std::string& path, const VectorSet& set);

}  // namespace gdr
