#pragma once

#include <cstdint>
#include <vector>

namespace gdr {

// Floating-point layered normalized min-sum over every row of the graph in
// row order, without early termination, as py3gpp's nrLDPCDecode does with
// 'Normalized min-sum'. llr holds the N = (Nb - 2) zc circular-buffer values
// (positive favours zero, fillers may be +infinity). The punctured 2 zc
// systematic bits start at zero.
struct FloatDecodeResult {
  std::vector<uint8_t> hard;     // Nb zc hard decisions, codeword order
  std::vector<double> posterior;  // Nb zc final values
  int iterations = 0;
};

// py3gpp 0.6.0 realigns a check message with np.roll through a helper that
// returns zeros for a shift of -1, so an edge whose table value is exactly
// Zc + 1 never passes a message. py3gpp_roll_quirk reproduces that for the
// comparison with py3gpp itself. The BLER reference leaves it off.
// A nonzero offset turns the decoder into offset min-sum (magnitudes times
// scale, less offset, at least zero), which py3gpp does not offer. It serves
// only to explain a BLER gap.
FloatDecodeResult float_decode(int bg, int zc, const std::vector<double>& llr,
                               int iterations, double scale = 0.75,
                               bool py3gpp_roll_quirk = false,
                               double offset = 0.0);

// Full-buffer rate recovery as py3gpp's nrRateRecoverLDPC does it: copies
// are summed in double precision and filler positions are +infinity.
std::vector<double> float_rate_recover(int bg, int zc, int filler, int rv,
                                       int qm, const std::vector<double>& llrs);

}  // namespace gdr
