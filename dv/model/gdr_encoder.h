#pragma once

#include <cstdint>
#include <vector>

namespace gdr {

// Systematic LDPC encoding of K = Kb zc bits (fillers given as zero) into the
// full Nb zc codeword, punctured columns included.
std::vector<uint8_t> ldpc_encode(int bg, int zc,
                                 const std::vector<uint8_t>& info);

// True when every check of the first rows rows is satisfied
bool syndrome_ok(int bg, int zc, const std::vector<uint8_t>& codeword,
                 int rows);

}  // namespace gdr
