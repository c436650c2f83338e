#include "gdr_bler.h"

#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <random>
#include <sstream>
#include <stdexcept>
#include <thread>

#include "gdr_basegraph.h"
#include "gdr_encoder.h"
#include "gdr_float_ldpc.h"
#include "gdr_ldpc.h"
#include "gdr_ratematch.h"

namespace gdr {

namespace {

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// amplitude of one dimension for its bits b0, b2, ... (38.211 5.1)
double pam_level(const uint8_t* bits, int count) {
  double level = 0.0;
  for (int i = count - 1; i >= 0; i--) {
    const double sign = 1.0 - 2.0 * bits[i];
    level = (i == count - 1) ? sign : sign * ((1 << (count - 1 - i)) - level);
  }
  return level;
}

double qam_norm(int qm) {
  switch (qm) {
    case 2:
      return std::sqrt(2.0);
    case 4:
      return std::sqrt(10.0);
    case 6:
      return std::sqrt(42.0);
    case 8:
      return std::sqrt(170.0);
    default:
      return 1.0;
  }
}

struct Pam {
  std::vector<double> level;               // per label
  std::vector<std::vector<uint8_t>> bits;  // per label
};

Pam make_pam(int count, double norm) {
  Pam pam;
  for (int label = 0; label < (1 << count); label++) {
    std::vector<uint8_t> bits(count);
    for (int i = 0; i < count; i++) {
      bits[i] = static_cast<uint8_t>((label >> i) & 1);
    }
    pam.level.push_back(pam_level(bits.data(), count) / norm);
    pam.bits.push_back(bits);
  }
  return pam;
}

void demap_dimension(const Pam& pam, double y, double n0, double* llr) {
  const int count = static_cast<int>(pam.bits[0].size());
  for (int i = 0; i < count; i++) {
    double best0 = INFINITY;
    double best1 = INFINITY;
    for (size_t label = 0; label < pam.level.size(); label++) {
      const double d = (y - pam.level[label]) * (y - pam.level[label]);
      if (pam.bits[label][i]) {
        best1 = std::min(best1, d);
      } else {
        best0 = std::min(best0, d);
      }
    }
    llr[i] = (best1 - best0) / n0;
  }
}

std::vector<uint8_t> rate_match_bits(const CbGeometry& geom, int rv, int qm,
                                     int e,
                                     const std::vector<uint8_t>& codeword) {
  const std::vector<int> walk =
      selection_walk(geom, k0(geom.bg, rv, geom.ncb, geom.zc), e);
  const int symbols = e / qm;
  std::vector<uint8_t> out(e);
  for (int m = 0; m < symbols; m++) {
    for (int i = 0; i < qm; i++) {
      out[i + m * qm] = codeword[walk[i * symbols + m] + 2 * geom.zc];
    }
  }
  return out;
}

struct BlockOutcome {
  bool fixed_error;
  bool float_error;
  bool plain_error;
  bool normalized_error;
};

BlockOutcome run_block(const BlerConfig& config, double snr_db,
                       uint64_t seed, BlerSample* sample = nullptr) {
  CbGeometry geom;
  geom.bg = config.bg;
  geom.zc = config.zc;
  geom.ils = lifting_set_index(config.zc);
  geom.ncb = geom.n();
  geom.filler = config.filler;
  const int e = bler_e(config);

  std::mt19937_64 rng(seed);
  std::vector<uint8_t> info(geom.k(), 0);
  for (int i = 0; i < geom.kprime(); i++) {
    info[i] = static_cast<uint8_t>(rng() & 1);
  }
  const std::vector<uint8_t> codeword = ldpc_encode(geom.bg, geom.zc, info);

  std::vector<int> rvs = {0};
  if (config.harq) {
    rvs.push_back(2);
  }
  CbSoft stored;
  stored.reset(geom.pages());
  Combined combined;
  std::vector<double> float_llr(geom.n(), 0.0);
  for (size_t t = 0; t < rvs.size(); t++) {
    const std::vector<uint8_t> bits =
        rate_match_bits(geom, rvs[t], config.qm, e, codeword);
    const std::vector<double> llr =
        awgn_llrs(bits, config.qm, snr_db, mix(seed + 1 + t));
    if (sample) {
      sample->rvs.push_back(rvs[t]);
      sample->e = e;
      sample->llrs.push_back(llr);
    }

    std::vector<int8_t> quantized(llr.size());
    for (size_t i = 0; i < llr.size(); i++) {
      quantized[i] = quantize_llr(llr[i], config.llr_scale);
    }
    const Recovered fresh = rate_recover(geom, rvs[t], config.qm, quantized);
    const HarqAction action =
        t == 0 ? HarqAction::kAppend : HarqAction::kCombine;
    combined = combine(geom, fresh, action, &stored);
    write_back(geom, combined, stored);

    const std::vector<double> recovered = float_rate_recover(
        geom.bg, geom.zc, geom.filler, rvs[t], config.qm, llr);
    for (int j = 0; j < geom.n(); j++) {
      float_llr[j] += recovered[j];
    }
  }

  const DecodeResult fixed =
      decode_cb(initial_posterior(geom, combined, config.iterations,
                                  config.et_en));
  const FloatDecodeResult reference = py3gpp_decode(
      geom.bg, geom.zc, float_llr, config.iterations,
      Py3gppAlgorithm::kOffsetMinSum, config.normalized_scale,
      kReferenceOffset);
  BlockOutcome outcome{false, false, false, false};
  const int kprime = geom.kprime();
  for (int i = 0; i < kprime; i++) {
    outcome.fixed_error |= fixed.hard[i] != info[i];
    outcome.float_error |= reference.hard[i] != info[i];
  }
  if (sample) {
    sample->info.assign(info.begin(), info.begin() + kprime);
    sample->reference_hard.assign(reference.hard.begin(),
                                  reference.hard.begin() + kprime);
  }

  // information decoders
  if (config.information) {
    const FloatDecodeResult plain =
        py3gpp_decode(geom.bg, geom.zc, float_llr, config.iterations,
                      Py3gppAlgorithm::kLayeredBeliefPropagation);
    const FloatDecodeResult normalized = py3gpp_decode(
        geom.bg, geom.zc, float_llr, config.iterations,
        Py3gppAlgorithm::kNormalizedMinSum, config.normalized_scale);
    for (int i = 0; i < kprime; i++) {
      outcome.plain_error |= plain.hard[i] != info[i];
      outcome.normalized_error |= normalized.hard[i] != info[i];
    }
    if (sample) {
      sample->plain_hard.assign(plain.hard.begin(),
                                plain.hard.begin() + kprime);
      sample->normalized_hard.assign(normalized.hard.begin(),
                                     normalized.hard.begin() + kprime);
    }
  }
  if (sample) {
    sample->fixed_error = outcome.fixed_error;
    sample->float_error = outcome.float_error;
  }
  return outcome;
}

uint64_t block_seed(const BlerConfig& config, double snr_db, int block) {
  const int64_t key = std::llround(snr_db * 1000.0);
  return mix(mix(config.seed) ^ mix(static_cast<uint64_t>(key)) ^
             static_cast<uint64_t>(block));
}

int thread_count(const BlerConfig& config) {
  if (config.threads > 0) {
    return config.threads;
  }
  return static_cast<int>(std::max(1u, std::thread::hardware_concurrency()));
}

struct RecordKey {
  int bg;
  double rate;
  int harq;
  int zc;
  int qm;
  int filler;
  int iterations;
  unsigned long long seed;
  int limit;
  int stop;
  double snr_db;
};

RecordKey record_key(const BlerConfig& config, double snr_db, int blocks,
                     int stop_errors) {
  RecordKey key;
  key.bg = config.bg;
  key.rate = config.rate;
  key.harq = config.harq ? 1 : 0;
  key.zc = config.zc;
  key.qm = config.qm;
  key.filler = config.filler;
  key.iterations = config.iterations;
  key.seed = config.seed;
  key.limit = blocks;
  key.stop = stop_errors;
  key.snr_db = snr_db;
  return key;
}

bool same_key(const RecordKey& a, const RecordKey& b) {
  return a.bg == b.bg && std::fabs(a.rate - b.rate) < 5e-7 &&
         a.harq == b.harq && a.zc == b.zc && a.qm == b.qm &&
         a.filler == b.filler && a.iterations == b.iterations &&
         a.seed == b.seed && a.limit == b.limit && a.stop == b.stop &&
         std::fabs(a.snr_db - b.snr_db) < 5e-4;
}

bool find_record(const std::string& path, const RecordKey& key,
                 BlerPoint& point) {
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') {
      continue;
    }
    std::istringstream fields(line);
    RecordKey found{};
    BlerPoint candidate;
    fields >> found.bg >> found.rate >> found.harq >> found.zc >> found.qm >>
        found.filler >> found.iterations >> found.seed >> found.limit >>
        found.stop >> found.snr_db >> candidate.blocks >>
        candidate.fixed_errors >> candidate.float_errors >>
        candidate.plain_errors >> candidate.normalized_errors;
    if (!fields) {
      throw std::runtime_error("bad line in " + path + ": " + line);
    }
    if (same_key(found, key)) {
      candidate.snr_db = key.snr_db;
      candidate.recorded = true;
      point = candidate;
      return true;
    }
  }
  return false;
}

void append_record(const std::string& path, const RecordKey& key,
                   const BlerPoint& point) {
  const bool fresh = !std::ifstream(path).good();
  std::FILE* file = std::fopen(path.c_str(), "a");
  if (!file) {
    throw std::runtime_error("cannot append to " + path);
  }
  if (fresh) {
    std::fprintf(file,
                 "# finished BLER points, appended by gdr_harness --bler "
                 "--points\n"
                 "# bg rate harq zc qm filler iterations seed limit stop "
                 "es_n0_db blocks model reference plain normalized\n");
  }
  std::fprintf(file,
               "%d %.6f %d %d %d %d %d %llu %d %d %.3f %d %d %d %d %d\n",
               key.bg, key.rate, key.harq, key.zc, key.qm, key.filler,
               key.iterations, key.seed, key.limit, key.stop, key.snr_db,
               point.blocks, point.fixed_errors, point.float_errors,
               point.plain_errors, point.normalized_errors);
  if (std::fclose(file) != 0) {
    throw std::runtime_error("cannot append to " + path);
  }
}

void check_config(const BlerConfig& config) {
  if (lifting_set_index(config.zc) < 0) {
    throw std::invalid_argument("zc is not a lifting size");
  }
  base_graph(config.bg);
  if (config.blocks < 1) {
    throw std::invalid_argument("blocks must be positive");
  }
}

}  // namespace

int8_t quantize_llr(double llr, double scale) {
  const double scaled = std::nearbyint(llr * scale);
  return static_cast<int8_t>(std::max(-127.0, std::min(127.0, scaled)));
}

std::vector<double> awgn_llrs(const std::vector<uint8_t>& bits, int qm,
                              double es_n0_db, uint64_t seed) {
  if (qm != 1 && qm != 2 && qm != 4 && qm != 6 && qm != 8) {
    throw std::invalid_argument("qm must be 1, 2, 4, 6 or 8");
  }
  if (bits.size() % static_cast<size_t>(qm) != 0) {
    throw std::invalid_argument("bit count is not a multiple of qm");
  }
  const double n0 = std::pow(10.0, -es_n0_db / 10.0);
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> noise(0.0, std::sqrt(n0 / 2.0));
  std::vector<double> llr(bits.size());

  if (qm == 1) {
    // BPSK on one axis sees half the complex noise
    for (size_t i = 0; i < bits.size(); i++) {
      const double y = (1.0 - 2.0 * bits[i]) + noise(rng);
      llr[i] = 4.0 * y / n0;
    }
    return llr;
  }

  const int per_dim = qm / 2;
  const Pam pam = make_pam(per_dim, qam_norm(qm));
  std::vector<uint8_t> dim_bits(per_dim);
  std::vector<double> dim_llr(per_dim);
  for (size_t s = 0; s < bits.size(); s += qm) {
    for (int axis = 0; axis < 2; axis++) {
      for (int i = 0; i < per_dim; i++) {
        dim_bits[i] = bits[s + axis + 2 * i];
      }
      const double y = pam_level(dim_bits.data(), per_dim) / qam_norm(qm) +
                       noise(rng);
      demap_dimension(pam, y, n0, dim_llr.data());
      for (int i = 0; i < per_dim; i++) {
        llr[s + axis + 2 * i] = dim_llr[i];
      }
    }
  }
  return llr;
}

double BlerPoint::fixed_bler() const {
  return blocks ? static_cast<double>(fixed_errors) / blocks : 0.0;
}

double BlerPoint::float_bler() const {
  return blocks ? static_cast<double>(float_errors) / blocks : 0.0;
}

double BlerPoint::plain_bler() const {
  return blocks ? static_cast<double>(plain_errors) / blocks : 0.0;
}

double BlerPoint::normalized_bler() const {
  return blocks ? static_cast<double>(normalized_errors) / blocks : 0.0;
}

bool BlerPoint::has_information() const {
  return plain_errors >= 0 && normalized_errors >= 0;
}

int bler_e(const BlerConfig& config) {
  const int k = graph_kb(config.bg) * config.zc;
  const double target = (k - config.filler) / config.rate;
  return config.qm * static_cast<int>(std::ceil(target / config.qm - 1e-9));
}

BlerPoint bler_point(const BlerConfig& config, double snr_db, int blocks,
                     int stop_errors) {
  const RecordKey key = record_key(config, snr_db, blocks, stop_errors);
  BlerPoint point;
  if (!config.record.empty() && find_record(config.record, key, point)) {
    return point;
  }

  const int threads = thread_count(config);
  point.snr_db = snr_db;
  while (point.blocks < blocks) {
    const int first = point.blocks;
    const int last = std::min(blocks, first + kBlerChunk);
    std::atomic<int> next(first);
    std::atomic<int> fixed_errors(0);
    std::atomic<int> float_errors(0);
    std::atomic<int> plain_errors(0);
    std::atomic<int> normalized_errors(0);
    auto worker = [&]() {
      for (int block = next++; block < last; block = next++) {
        const BlockOutcome outcome =
            run_block(config, snr_db, block_seed(config, snr_db, block));
        fixed_errors += outcome.fixed_error ? 1 : 0;
        float_errors += outcome.float_error ? 1 : 0;
        plain_errors += outcome.plain_error ? 1 : 0;
        normalized_errors += outcome.normalized_error ? 1 : 0;
      }
    };
    std::vector<std::thread> pool;
    for (int t = 0; t < threads; t++) {
      pool.emplace_back(worker);
    }
    for (std::thread& thread : pool) {
      thread.join();
    }
    point.blocks = last;
    point.fixed_errors += fixed_errors;
    point.float_errors += float_errors;
    point.plain_errors += plain_errors;
    point.normalized_errors += normalized_errors;
    if (stop_errors > 0 && point.fixed_errors >= stop_errors &&
        point.float_errors >= stop_errors) {
      break;
    }
  }
  if (!config.information) {
    point.plain_errors = -1;
    point.normalized_errors = -1;
  }

  if (!config.record.empty()) {
    append_record(config.record, key, point);
  }
  return point;
}

std::vector<BlerPoint> bler_sweep(const BlerConfig& config) {
  check_config(config);
  std::vector<BlerPoint> points;
  for (double snr : config.snr_db) {
    points.push_back(bler_point(config, snr, config.blocks, 0));
  }
  return points;
}

BlerCurve bler_search(const BlerConfig& config, const BlerSearch& search) {
  check_config(config);
  if (search.step <= 0.0 || search.pilot_blocks < 1 || search.limit < 2) {
    throw std::invalid_argument("bad search grid");
  }
  BlerCurve curve;
  auto snr_at = [&](int i) { return search.first + i * search.step; };
  auto both_high = [](const BlerPoint& point) {
    return point.fixed_bler() >= 0.5 && point.float_bler() >= 0.5;
  };
  auto pilot = [&](int i) {
    curve.pilot.push_back(
        bler_point(config, snr_at(i), search.pilot_blocks, 0));
    return curve.pilot.back();
  };

  // pilot: highest grid point with model and reference at 50% or more
  int low = 0;
  if (both_high(pilot(0))) {
    while (low < search.limit && both_high(pilot(low + 1))) {
      low++;
    }
  } else {
    bool found = false;
    while (!found && -low < search.limit) {
      low--;
      found = both_high(pilot(low));
    }
    if (!found) {
      return curve;
    }
  }
  std::sort(curve.pilot.begin(), curve.pilot.end(),
            [](const BlerPoint& a, const BlerPoint& b) {
              return a.snr_db < b.snr_db;
            });

  // full points until model and reference are below 10%
  for (int i = low; i < low + search.limit; i++) {
    curve.points.push_back(
        bler_point(config, snr_at(i), config.blocks, search.stop_errors));
    const BlerPoint& point = curve.points.back();
    if (point.fixed_bler() < 0.1 && point.float_bler() < 0.1) {
      double snr = 0.0;
      curve.bracketed =
          bler_crossing(curve.points, BlerDecoder::kModel, snr) &&
          bler_crossing(curve.points, BlerDecoder::kReference, snr);
      break;
    }
  }
  return curve;
}

bool bler_crossing(const std::vector<BlerPoint>& points, BlerDecoder decoder,
                   double& snr_db) {
  auto bler = [decoder](const BlerPoint& point) {
    switch (decoder) {
      case BlerDecoder::kModel:
        return point.fixed_bler();
      case BlerDecoder::kReference:
        return point.float_bler();
      case BlerDecoder::kPlain:
        return point.plain_bler();
      default:
        return point.normalized_bler();
    }
  };
  const bool information =
      decoder == BlerDecoder::kPlain || decoder == BlerDecoder::kNormalized;
  for (size_t i = 1; i < points.size(); i++) {
    if (information && (!points[i - 1].has_information() ||
                        !points[i].has_information())) {
      continue;
    }
    const double a = bler(points[i - 1]);
    double b = bler(points[i]);
    if (a >= 0.1 && b < 0.1) {
      b = std::max(b, 0.5 / std::max(points[i].blocks, 1));
      const double t =
          (std::log(a) - std::log(0.1)) / (std::log(a) - std::log(b));
      snr_db = points[i - 1].snr_db +
               t * (points[i].snr_db - points[i - 1].snr_db);
      return true;
    }
  }
  return false;
}

BlerSample bler_sample(const BlerConfig& config, double snr_db,
                       uint64_t seed) {
  check_config(config);
  BlerSample sample;
  run_block(config, snr_db, seed, &sample);
  return sample;
}

std::vector<double> parse_snr_range(const std::string& text) {
  std::vector<double> fields;
  std::stringstream stream(text);
  std::string field;
  while (std::getline(stream, field, ':')) {
    fields.push_back(std::stod(field));
  }
  if (fields.size() == 1) {
    return fields;
  }
  if (fields.size() != 3 || fields[1] <= 0.0 || fields[2] < fields[0]) {
    throw std::invalid_argument("snr range must be first:step:last");
  }
  std::vector<double> values;
  const int steps =
      static_cast<int>(std::floor((fields[2] - fields[0]) / fields[1] + 1e-9));
  for (int i = 0; i <= steps; i++) {
    values.push_back(fields[0] + i * fields[1]);
  }
  return values;
}

}  // namespace gdr
