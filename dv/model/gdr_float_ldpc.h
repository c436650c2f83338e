#pragma once

#include <cstdint>
#include <vector>

namespace gdr {

// Floating-point layered min-sum over every row of the graph in row order,
// without early termination, as py3gpp's nrLDPCDecode computes it. llr holds
// the N = (Nb - 2) zc circular-buffer values (positive favours zero, fillers
// may be +infinity). The punctured 2 zc systematic bits start at zero.
struct FloatDecodeResult {
  std::vector<uint8_t> hard;     // Nb zc hard decisions, codeword order
  std::vector<double> posterior;  // Nb zc final values
  int iterations = 0;
};

// Both minima are multiplied by scale, less offset, at least zero.
// py3gpp 0.6.0 realigns a check message with np.roll through a helper that
// returns zeros for a shift of -1, so an edge whose table value is exactly
// Zc + 1 never passes a message. py3gpp_roll_quirk reproduces that for the
// comparison with py3gpp itself. The BLER reference leaves it off.
FloatDecodeResult float_decode(int bg, int zc, const std::vector<double>& llr,
                               int iterations, double scale = 0.75,
                               bool py3gpp_roll_quirk = false,
                               double offset = 0.0);

enum class Py3gppAlgorithm {
  kLayeredBeliefPropagation,
  kNormalizedMinSum,
  kOffsetMinSum,
};

// The decoder of py3gpp 0.6.0 nrLDPCDecode for each Algorithm, with its
// offset fault worked around. 'Normalized min-sum' multiplies both minima by
// scaling_factor. 'Offset min-sum' subtracts offset from both minima and
// clamps them at zero, which that release never does because it ignores its
// Offset argument and runs plain min-sum. 'Layered belief propagation' is
// plain min-sum.
FloatDecodeResult py3gpp_decode(int bg, int zc, const std::vector<double>& llr,
                                int iterations, Py3gppAlgorithm algorithm,
                                double scaling_factor = 0.75,
                                double offset = 0.5);

// Full-buffer rate recovery as py3gpp's nrRateRecoverLDPC does it: copies
// are summed in double precision and filler positions are +infinity.
std::vector<double> float_rate_recover(int bg, int zc, int filler, int rv,
                                       int qm, const std::vector<double>& llrs);

}  // namespace gdr
