#include "gdr_float_ldpc.h"

#include <algorithm>
#include <cmath>
#include <limits>
#include <stdexcept>

#include "gdr_basegraph.h"
#include "gdr_ratematch.h"

namespace gdr {

namespace {

// a table lookup keeps the sign of a message off a mispredicted branch
constexpr double kSign[2] = {1.0, -1.0};

}  // namespace

FloatDecodeResult float_decode(int bg, int zc, const std::vector<double>& llr,
                               int iterations, double scale,
                               bool py3gpp_roll_quirk, double offset) {
  const BaseGraph& graph = base_graph(bg);
  const int ils = lifting_set_index(zc);
  if (ils < 0) {
    throw std::invalid_argument("zc is not a lifting size");
  }
  const size_t n = static_cast<size_t>(graph.cols - 2) * zc;
  if (llr.size() != n) {
    throw std::invalid_argument("llr size is not (Nb - 2) zc");
  }

  std::vector<double> post(static_cast<size_t>(graph.cols) * zc, 0.0);
  std::copy(llr.begin(), llr.end(), post.begin() + 2 * zc);

  std::vector<double> check(static_cast<size_t>(graph.edges()) * zc, 0.0);
  std::vector<double> t_reg(static_cast<size_t>(graph.cols) * zc);
  std::vector<double> min1(zc);
  std::vector<double> min2(zc);
  std::vector<int> position(zc);
  std::vector<uint8_t> negative(zc);
  std::vector<double> aligned(zc);
  const double infinity = std::numeric_limits<double>::infinity();

  for (int iter = 0; iter < iterations; iter++) {
    size_t r_index = 0;
    for (int row = 0; row < graph.rows; row++) {
      const std::vector<Edge>& edges = graph.row_edges[row];
      const int degree = static_cast<int>(edges.size());

      // subtract and align
      for (int t = 0; t < degree; t++) {
        const int shift = edges[t].value[ils] % zc;
        double* column = &post[static_cast<size_t>(edges[t].col) * zc];
        const double* r = &check[(r_index + t) * zc];
        for (int l = 0; l < zc; l++) {
          column[l] -= r[l];
        }
        double* t_row = &t_reg[static_cast<size_t>(t) * zc];
        std::copy(column + shift, column + zc, t_row);
        std::copy(column, column + shift, t_row + (zc - shift));
      }

      // first and second minimum, first index wins a tie
      std::fill(min1.begin(), min1.end(), infinity);
      std::fill(min2.begin(), min2.end(), infinity);
      std::fill(position.begin(), position.end(), 0);
      std::fill(negative.begin(), negative.end(), 0);
      for (int t = 0; t < degree; t++) {
        const double* t_row = &t_reg[static_cast<size_t>(t) * zc];
        for (int l = 0; l < zc; l++) {
          const double mag = std::fabs(t_row[l]);
          const bool lower = mag < min1[l];
          min2[l] = lower ? min1[l] : (mag < min2[l] ? mag : min2[l]);
          min1[l] = lower ? mag : min1[l];
          position[l] = lower ? t : position[l];
          negative[l] ^= t_row[l] < 0 ? 1 : 0;
        }
      }
      for (int l = 0; l < zc; l++) {
        min1[l] = std::max(min1[l] * scale - offset, 0.0);
        min2[l] = std::max(min2[l] * scale - offset, 0.0);
      }

      // realign and add
      for (int t = 0; t < degree; t++) {
        const int shift = edges[t].value[ils] % zc;
        const bool dropped =
            py3gpp_roll_quirk && edges[t].value[ils] == zc + 1;
        double* column = &post[static_cast<size_t>(edges[t].col) * zc];
        double* r = &check[(r_index + t) * zc];
        const double* t_row = &t_reg[static_cast<size_t>(t) * zc];
        for (int l = 0; l < zc; l++) {
          const double mag = position[l] == t ? min2[l] : min1[l];
          aligned[l] = mag * kSign[(t_row[l] < 0 ? 1 : 0) ^ negative[l]];
        }
        if (dropped) {
          std::fill(aligned.begin(), aligned.end(), 0.0);
        }
        std::copy(aligned.begin(), aligned.begin() + (zc - shift), r + shift);
        std::copy(aligned.begin() + (zc - shift), aligned.end(), r);
        for (int l = 0; l < zc; l++) {
          column[l] += r[l];
        }
      }
      r_index += degree;
    }
  }

  FloatDecodeResult result;
  result.iterations = iterations;
  result.hard.resize(post.size());
  for (size_t i = 0; i < post.size(); i++) {
    result.hard[i] = post[i] < 0 ? 1 : 0;
  }
  result.posterior = std::move(post);
  return result;
}

FloatDecodeResult py3gpp_decode(int bg, int zc, const std::vector<double>& llr,
                                int iterations, Py3gppAlgorithm algorithm,
                                double scaling_factor, double offset) {
  switch (algorithm) {
    case Py3gppAlgorithm::kNormalizedMinSum:
      return float_decode(bg, zc, llr, iterations, scaling_factor);
    case Py3gppAlgorithm::kOffsetMinSum:
      return float_decode(bg, zc, llr, iterations, 1.0, false, offset);
    default:
      return float_decode(bg, zc, llr, iterations, 1.0);
  }
}

std::vector<double> float_rate_recover(int bg, int zc, int filler, int rv,
                                       int qm,
                                       const std::vector<double>& llrs) {
  CbGeometry geom;
  geom.bg = bg;
  geom.zc = zc;
  geom.ils = lifting_set_index(zc);
  geom.ncb = geom.n();
  geom.filler = filler;

  const size_t e = llrs.size();
  if (qm <= 0 || e % static_cast<size_t>(qm) != 0) {
    throw std::invalid_argument("e is not a multiple of qm");
  }
  const size_t symbols = e / static_cast<size_t>(qm);
  std::vector<double> ordered(e);
  for (size_t m = 0; m < symbols; m++) {
    for (size_t i = 0; i < static_cast<size_t>(qm); i++) {
      ordered[i * symbols + m] = llrs[i + m * qm];
    }
  }

  std::vector<double> out(geom.n(), 0.0);
  for (int j = geom.filler_start(); j < geom.filler_end(); j++) {
    out[j] = std::numeric_limits<double>::infinity();
  }
  const std::vector<int> walk = selection_walk(
      geom, k0(bg, rv, geom.ncb, zc), static_cast<int>(e));
  for (size_t k = 0; k < e; k++) {
    out[walk[k]] += ordered[k];
  }
  return out;
}

}  // namespace gdr
