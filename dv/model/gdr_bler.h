#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "gdr_ldpc.h"

namespace gdr {

// Float LLRs are scaled by this factor and rounded to the 8-bit input format
// (one LSB is half a natural-log unit), so the 6-bit channel range covers
// +-15.5 and the min-sum offset of one LSB is 0.5.
constexpr double kInputLlrScale = 2.0;

// The model's min-sum offset in natural-log LLR units, the Offset handed to
// py3gpp's nrLDPCDecode with 'Offset min-sum'. It equals 0.5, the default of
// that argument.
constexpr double kReferenceOffset = kMinSumOffset / kInputLlrScale;

int8_t quantize_llr(double llr, double scale = kInputLlrScale);

// Gray QAM of TS 38.211 section 5.1 (BPSK for qm 1) at unit symbol energy,
// AWGN with es/n0 given in dB, and max-log demapping. Bits are in
// transmission order and the LLRs come back in the same order.
std::vector<double> awgn_llrs(const std::vector<uint8_t>& bits, int qm,
                              double es_n0_db, uint64_t seed);

struct BlerConfig {
  int bg = 1;
  int zc = 384;
  int filler = 0;
  double rate = 1.0 / 3.0;  // K' / E
  int qm = 2;
  bool harq = false;        // rv0 then rv2 with fresh noise, combined
  int iterations = 8;       // iteration limit of both decoders
  bool et_en = true;        // fixed-point model only, see below
  double llr_scale = kInputLlrScale;
  double normalized_scale = 0.75;  // py3gpp 'Normalized min-sum', information
  bool information = true;  // also decode plain and normalized min-sum
  std::vector<double> snr_db;
  int blocks = 1000;
  uint64_t seed = 1;
  int threads = 0;          // 0 asks the hardware
  std::string record;       // file of finished points, empty for none
};

// float_errors count the reference, py3gpp's 'Offset min-sum' with its offset
// applied. plain_errors count plain min-sum, which is what py3gpp 0.6.0 runs
// for 'Offset min-sum' and 'Layered belief propagation', and
// normalized_errors its 'Normalized min-sum'. Both are information, and -1
// when they were not decoded.
struct BlerPoint {
  double snr_db = 0.0;
  int blocks = 0;
  int fixed_errors = 0;
  int float_errors = 0;
  int plain_errors = 0;
  int normalized_errors = 0;
  bool recorded = false;  // read from the record, not decoded in this run
  double fixed_bler() const;
  double float_bler() const;
  double plain_bler() const;
  double normalized_bler() const;
  bool has_information() const;
};

enum class BlerDecoder { kModel, kReference, kPlain, kNormalized };

int bler_e(const BlerConfig& config);

// A block error is any wrong bit among the K' information bits. The float
// reference always runs every iteration. The fixed-point model runs with
// early termination by default because, with it off, the 8-bit posterior
// saturates after convergence at high SNR and decoding can diverge.
std::vector<BlerPoint> bler_sweep(const BlerConfig& config);

// One point of blocks decoded in chunks of kBlerChunk, stopping after the
// first chunk at which the model and the reference have both counted
// stop_errors block errors (0 never stops early). The result does not depend
// on the thread count, nor do the counts of those two on config.information.
// With config.record set, a point already in that file is taken from it and
// a new one is appended when it is finished, so an interrupted run resumes.
// The record is keyed by configuration, seed, snr_db, blocks and
// stop_errors, and must be emptied when a decoder changes.
constexpr int kBlerChunk = 1000;
BlerPoint bler_point(const BlerConfig& config, double snr_db, int blocks,
                     int stop_errors);

// Search along the grid first + i step, for any whole i. A pilot of
// pilot_blocks finds the highest point where the model and the reference are
// both at or above 50% BLER. From there, points of config.blocks (or
// stop_errors) run upward until both are below 10%. The information decoders
// do not steer the search, because plain min-sum would add up to five points
// of full length at low rates. limit bounds the points in each search.
struct BlerSearch {
  double first = 0.5;
  double step = 0.25;
  int pilot_blocks = 200;
  int stop_errors = 2000;
  int limit = 40;
};

struct BlerCurve {
  std::vector<BlerPoint> pilot;
  std::vector<BlerPoint> points;
  bool bracketed = false;
};

BlerCurve bler_search(const BlerConfig& config, const BlerSearch& search);

// SNR where the BLER falls through 10%, interpolated on a log scale between
// the two points around it. A point without errors counts as half an error.
bool bler_crossing(const std::vector<BlerPoint>& points, BlerDecoder decoder,
                   double& snr_db);

inline bool bler_crossing(const std::vector<BlerPoint>& points, bool fixed,
                          double& snr_db) {
  return bler_crossing(
      points, fixed ? BlerDecoder::kModel : BlerDecoder::kReference, snr_db);
}

// One block as the float decoders see it, for the comparison with py3gpp:
// the channel LLRs of every transmission in transmission order and the K'
// hard decisions of each float decoder.
struct BlerSample {
  std::vector<int> rvs;
  int e = 0;
  std::vector<std::vector<double>> llrs;
  std::vector<uint8_t> info;
  std::vector<uint8_t> reference_hard;
  std::vector<uint8_t> plain_hard;
  std::vector<uint8_t> normalized_hard;
  bool fixed_error = false;
  bool float_error = false;
};

BlerSample bler_sample(const BlerConfig& config, double snr_db,
                       uint64_t seed);

// SNR list "first:step:last"
std::vector<double> parse_snr_range(const std::string& text);

}  // namespace gdr
