#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <iostream>
#include <limits>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "gdr_bler.h"
#include "gdr_crc.h"
#include "gdr_encoder.h"
#include "gdr_float_ldpc.h"
#include "gdr_model.h"
#include "gdr_ratematch.h"
#include "gdr_queue_model.h"
#include "gdr_segment.h"
#include "gdr_vectors.h"

namespace {

constexpr long kInfMark = 99999;

int checks = 0;
int failures = 0;

void check(bool ok, const std::string& what) {
  checks++;
  if (!ok) {
    failures++;
    if (failures <= 40) {
      std::cout << "FAIL " << what << "\n";
    }
  }
}

class CaseFile {
 public:
  explicit CaseFile(const std::string& path) : stream_(path) {
    if (!stream_) {
      throw std::runtime_error("missing case file " + path);
    }
  }

  std::vector<long> numbers() {
    std::string line;
    if (!std::getline(stream_, line)) {
      throw std::runtime_error("case file ends early");
    }
    std::vector<long> out;
    std::stringstream fields(line);
    long value;
    while (fields >> value) {
      out.push_back(value);
    }
    return out;
  }

  std::vector<std::string> words() {
    std::string line;
    if (!std::getline(stream_, line)) {
      throw std::runtime_error("case file ends early");
    }
    std::vector<std::string> out;
    std::stringstream fields(line);
    std::string word;
    while (fields >> word) {
      out.push_back(word);
    }
    return out;
  }

  int count() { return static_cast<int>(numbers().at(0)); }

 private:
  std::ifstream stream_;
};

std::string tag(const std::string& name, const std::vector<long>& params) {
  std::string out = name;
  for (long p : params) {
    out += " " + std::to_string(p);
  }
  return out;
}

gdr::CbGeometry full_buffer(int bg, int zc, int filler) {
  gdr::CbGeometry geom;
  geom.bg = bg;
  geom.zc = zc;
  geom.ils = gdr::lifting_set_index(zc);
  geom.ncb = geom.n();
  geom.filler = filler;
  return geom;
}

// crc

uint32_t bitwise_crc(const std::vector<uint8_t>& bits, int width,
                     uint32_t poly) {
  std::vector<uint8_t> reg(width, 0);
  std::vector<uint8_t> taps(width);
  for (int i = 0; i < width; i++) {
    taps[i] = (poly >> i) & 1;
  }
  for (uint8_t bit : bits) {
    const uint8_t feedback = reg[width - 1] ^ bit;
    for (int i = width - 1; i > 0; i--) {
      reg[i] = reg[i - 1] ^ (feedback & taps[i]);
    }
    reg[0] = feedback & taps[0];
  }
  uint32_t out = 0;
  for (int i = 0; i < width; i++) {
    out |= static_cast<uint32_t>(reg[i]) << i;
  }
  return out;
}

void test_crc(const std::string& dir) {
  const struct {
    gdr::CrcType type;
    const char* name;
    uint32_t check_value;
  } kinds[] = {{gdr::CrcType::kCrc24a, "24A", 0xcde703},
               {gdr::CrcType::kCrc24b, "24B", 0x23ef52},
               {gdr::CrcType::kCrc16, "16", 0x31c3}};

  // catalogue check values over the ascii string 123456789
  std::vector<uint8_t> ascii;
  for (char ch : std::string("123456789")) {
    for (int b = 7; b >= 0; b--) {
      ascii.push_back((ch >> b) & 1);
    }
  }
  for (const auto& kind : kinds) {
    check(gdr::crc_bits(ascii, kind.type) == kind.check_value,
          std::string("crc check value ") + kind.name);
  }

  // independent bitwise register on random lengths
  std::mt19937 rng(17);
  for (const auto& kind : kinds) {
    for (int length : {0, 1, 5, 8, 9, 63, 64, 1000, 8448}) {
      std::vector<uint8_t> bits(length);
      for (auto& bit : bits) {
        bit = rng() & 1;
      }
      const int width = gdr::crc_length(kind.type);
      check(gdr::crc_bits(bits, kind.type) ==
                bitwise_crc(bits, width, gdr::crc_poly(kind.type)),
            std::string("crc bitwise ") + kind.name + " " +
                std::to_string(length));
      gdr::append_crc(bits, kind.type);
      check(gdr::crc_bits(bits, kind.type) == 0,
            std::string("crc zero remainder ") + kind.name);
      bits.push_back(0);
      bits.push_back(0);
      check(gdr::crc_bits(bits, kind.type) == 0,
            std::string("crc trailing zero pad ") + kind.name);
      bits[bits.size() / 2] ^= 1;
      check(gdr::crc_bits(bits, kind.type) != 0,
            std::string("crc detects a flipped bit ") + kind.name);
    }
  }

  // py3gpp nrCRCEncode
  CaseFile file(dir + "/crc.txt");
  const int cases = file.count();
  for (int c = 0; c < cases; c++) {
    const std::vector<std::string> head = file.words();
    const std::vector<long> coded = file.numbers();
    const int length = std::stoi(head.at(1));
    gdr::CrcType type = gdr::CrcType::kCrc16;
    if (head.at(0) == "24A") {
      type = gdr::CrcType::kCrc24a;
    } else if (head.at(0) == "24B") {
      type = gdr::CrcType::kCrc24b;
    }
    std::vector<uint8_t> bits(coded.begin(), coded.begin() + length);
    gdr::append_crc(bits, type);
    check(std::vector<long>(bits.begin(), bits.end()) == coded,
          "crc py3gpp " + head.at(0) + " " + head.at(1));
  }
}

// segmentation

void test_segmentation(const std::string& dir) {
  CaseFile file(dir + "/segment.txt");
  const int cases = file.count();
  for (int c = 0; c < cases; c++) {
    const std::vector<long> v = file.numbers();
    const gdr::Segmentation seg =
        gdr::segment(static_cast<int>(v[0]), static_cast<int>(v[1]));
    check(seg.valid && seg.c == v[2] && seg.kprime == v[3] && seg.zc == v[4] &&
              seg.f == v[5],
          tag("segmentation", v));
  }
  check(!gdr::segment(1, 0).valid, "segmentation rejects a of zero");
}

// rate recovery against nrRateRecoverLDPC

void test_rate_recovery(const std::string& dir) {
  CaseFile file(dir + "/ratematch.txt");
  const int cases = file.count();
  for (int c = 0; c < cases; c++) {
    const std::vector<long> p = file.numbers();
    const std::vector<long> raw = file.numbers();
    const std::vector<long> ref = file.numbers();
    const gdr::CbGeometry geom = full_buffer(
        static_cast<int>(p[0]), static_cast<int>(p[1]), static_cast<int>(p[2]));
    std::vector<int8_t> llrs(raw.begin(), raw.end());
    const gdr::Recovered got = gdr::rate_recover(
        geom, static_cast<int>(p[4]), static_cast<int>(p[3]), llrs);

    bool ok = static_cast<int>(ref.size()) == geom.n();
    for (int j = 0; ok && j < geom.n(); j++) {
      if (geom.is_filler(j)) {
        ok = ref[j] == kInfMark && !got.reached[j];
      } else if (got.reached[j]) {
        ok = got.value[j] == gdr::sat6(static_cast<int>(ref[j]));
      } else {
        ok = ref[j] == 0;
      }
    }
    check(ok, tag("rate recovery", p));
  }
}

// bit selection and interleaving against nrRateMatchLDPC

void test_rate_match(const std::string& dir) {
  CaseFile file(dir + "/ratematch_tx.txt");
  const int cases = file.count();
  for (int c = 0; c < cases; c++) {
    const std::vector<long> p = file.numbers();
    const std::vector<long> buffer = file.numbers();
    const std::vector<long> ref = file.numbers();
    const gdr::CbGeometry geom = full_buffer(
        static_cast<int>(p[0]), static_cast<int>(p[1]), static_cast<int>(p[2]));
    const int qm = static_cast<int>(p[3]);
    const int e = static_cast<int>(p[5]);
    const std::vector<int> walk = gdr::selection_walk(
        geom, gdr::k0(geom.bg, static_cast<int>(p[4]), geom.ncb, geom.zc), e);
    const int symbols = e / qm;
    bool ok = static_cast<int>(ref.size()) == e;
    for (int m = 0; ok && m < symbols; m++) {
      for (int i = 0; ok && i < qm; i++) {
        ok = ref[i + m * qm] == buffer[walk[i * symbols + m]];
      }
    }
    check(ok, tag("rate match", p));
  }
}

// encoder and fixed-point decoder on py3gpp codewords

gdr::DecodeInput codeword_input(const gdr::CbGeometry& geom,
                                const std::vector<uint8_t>& codeword,
                                int layers, double sigma, uint32_t seed) {
  gdr::DecodeInput input;
  input.bg = geom.bg;
  input.zc = geom.zc;
  input.ils = geom.ils;
  input.layers = layers;
  input.iter_limit = 20;
  input.et_en = true;
  const int cols = geom.kb() + layers;
  std::mt19937 rng(seed);
  std::normal_distribution<double> noise(0.0, 1.0);
  for (int b = 0; b < cols * geom.zc; b++) {
    const double x = 1.0 - 2.0 * codeword[b] + sigma * noise(rng);
    int value = gdr::sat6(static_cast<int>(std::lround(x * 8.0)));
    if (b < 2 * geom.zc) {
      value = 0;
    } else if (b >= geom.kprime() && b < geom.k()) {
      value = gdr::kPostMax;
    }
    input.posterior.push_back(value);
  }
  return input;
}

void test_codewords(const std::string& dir) {
  CaseFile file(dir + "/codewords.txt");
  const int cases = file.count();
  for (int c = 0; c < cases; c++) {
    const std::vector<long> p = file.numbers();
    const std::vector<long> bits = file.numbers();
    const gdr::CbGeometry geom = full_buffer(
        static_cast<int>(p[0]), static_cast<int>(p[1]), static_cast<int>(p[2]));
    const std::vector<uint8_t> codeword(bits.begin(), bits.end());
    const std::vector<uint8_t> info(codeword.begin(),
                                    codeword.begin() + geom.k());
    check(gdr::ldpc_encode(geom.bg, geom.zc, info) == codeword,
          tag("encoder matches py3gpp", p));
    check(gdr::syndrome_ok(geom.bg, geom.zc, codeword,
                           gdr::graph_rows(geom.bg)),
          tag("py3gpp codeword syndrome", p));

    // noiseless input stops within two iterations at every layer count
    for (int layers : {4, 9, gdr::graph_rows(geom.bg)}) {
      const gdr::DecodeInput input = codeword_input(geom, codeword, layers,
                                                    0.0, 1);
      const gdr::DecodeResult result = gdr::decode_cb(input);
      const std::vector<uint8_t> expected(
          codeword.begin(), codeword.begin() + input.posterior.size());
      check(result.hard == expected && result.converged &&
                result.iterations <= 2,
            tag("noiseless decode", p) + " layers " + std::to_string(layers) +
                " iterations " + std::to_string(result.iterations));

      gdr::DecodeInput no_et = input;
      no_et.et_en = false;
      no_et.iter_limit = 3;
      const gdr::DecodeResult full = gdr::decode_cb(no_et);
      check(full.hard == expected && full.converged && full.iterations == 3,
            tag("noiseless decode without early termination", p));
    }

    // moderate noise at rate 1/3 or below, every layer active
    for (uint32_t seed : {2u, 3u, 4u}) {
      const gdr::DecodeInput input = codeword_input(
          geom, codeword, gdr::graph_rows(geom.bg), 0.55, seed);
      const gdr::DecodeResult result = gdr::decode_cb(input);
      bool ok = result.converged;
      for (int b = 0; b < geom.kprime(); b++) {
        ok = ok && result.hard[b] == codeword[b];
      }
      check(ok, tag("noisy decode", p) + " seed " + std::to_string(seed));
    }
  }
}

// rate recovery, combining and write-back against spec_frontend.py

void test_harq(const std::string& dir) {
  CaseFile file(dir + "/harq.txt");
  const int scenarios = file.count();
  for (int s = 0; s < scenarios; s++) {
    const std::vector<long> head = file.numbers();
    gdr::CbGeometry geom;
    geom.bg = static_cast<int>(head[0]);
    geom.zc = static_cast<int>(head[1]);
    geom.ils = gdr::lifting_set_index(geom.zc);
    geom.ncb = static_cast<int>(head[2]);
    geom.filler = static_cast<int>(head[3]);
    // pages start with stale contents, as if another process had used them
    gdr::CbSoft stored;
    stored.reset(geom.pages());
    std::mt19937 stale(static_cast<uint32_t>(s));
    for (int& value : stored.value) {
      value = static_cast<int>(stale() % 63) - 31;
    }
    for (int step = 0; step < head[4]; step++) {
      const std::vector<long> p = file.numbers();
      const std::vector<long> llrs = file.numbers();
      const std::vector<long> post = file.numbers();
      const std::vector<long> written = file.numbers();
      const std::vector<long> image = file.numbers();
      const gdr::HarqAction action =
          p[3] == 1 ? gdr::HarqAction::kCombine
                    : (p[3] == 2 ? gdr::HarqAction::kAppend
                                 : gdr::HarqAction::kNone);
      const gdr::Recovered fresh =
          gdr::rate_recover(geom, static_cast<int>(p[0]),
                            static_cast<int>(p[1]),
                            std::vector<int8_t>(llrs.begin(), llrs.end()));
      const gdr::Combined combined =
          gdr::combine(geom, fresh, action, &stored);
      if (action != gdr::HarqAction::kNone) {
        gdr::write_back(geom, combined, stored);
      }
      const gdr::DecodeInput input =
          gdr::initial_posterior(geom, combined, 5, true);
      const std::string name = tag("harq", head) + " step " +
                               std::to_string(step);
      check(input.layers == p[4], name + " active layers");
      check(std::vector<long>(input.posterior.begin(), input.posterior.end()) ==
                post,
            name + " initial posterior");
      check(std::vector<long>(stored.written.begin(), stored.written.end()) ==
                written,
            name + " written flags");
      bool same = stored.value.size() == image.size();
      for (size_t j = 0; same && j < image.size(); j++) {
        same = !stored.written[j / gdr::kHarqPageLlrs] ||
               stored.value[j] == image[j];
      }
      check(same, name + " stored soft bits of written pages");
    }
  }
}

// fixed-point decoder against the numpy implementation of the arithmetic

void test_fixed_decoder(const std::string& dir) {
  CaseFile file(dir + "/fixed_decoder.txt");
  const int cases = file.count();
  for (int c = 0; c < cases; c++) {
    const std::vector<long> p = file.numbers();
    const std::vector<long> post = file.numbers();
    const std::vector<long> hard = file.numbers();
    gdr::DecodeInput input;
    input.bg = static_cast<int>(p[0]);
    input.zc = static_cast<int>(p[1]);
    input.ils = static_cast<int>(p[2]);
    input.layers = static_cast<int>(p[3]);
    input.iter_limit = static_cast<int>(p[4]);
    input.et_en = p[5] != 0;
    input.posterior.assign(post.begin(), post.end());
    const gdr::DecodeResult result = gdr::decode_cb(input);
    check(std::vector<long>(result.hard.begin(), result.hard.end()) == hard &&
              result.iterations == p[6] && result.converged == (p[7] != 0),
          tag("fixed decoder", p) + " got iterations " +
              std::to_string(result.iterations));
  }

  bool threw = false;
  try {
    gdr::DecodeInput bad;
    bad.bg = 1;
    bad.zc = 17;
    gdr::decode_cb(bad);
  } catch (const std::invalid_argument&) {
    threw = true;
  }
  check(threw, "decoder rejects a zc outside the lifting sizes");
}

// float decoder against nrLDPCDecode

void test_float_decoder(const std::string& dir) {
  CaseFile file(dir + "/float_decoder.txt");
  const int cases = file.count();
  for (int c = 0; c < cases; c++) {
    const std::vector<long> p = file.numbers();
    const std::vector<long> llr_fixed = file.numbers();
    const std::vector<long> hard = file.numbers();
    std::vector<double> llr;
    for (long v : llr_fixed) {
      llr.push_back(v == kInfMark * 64 ? std::numeric_limits<double>::infinity()
                                       : v / 64.0);
    }
    const gdr::FloatDecodeResult result =
        gdr::float_decode(static_cast<int>(p[0]), static_cast<int>(p[1]), llr,
                          static_cast<int>(p[2]), 0.75, true);
    bool ok = static_cast<long>(hard.size()) == p[3];
    for (size_t i = 0; ok && i < hard.size(); i++) {
      ok = result.hard[i] == hard[i];
    }
    check(ok, tag("float decoder", p));
  }
}

// layer order against the generated table in the documentation

void test_layer_order(const std::string& doc) {
  std::ifstream file(doc);
  check(static_cast<bool>(file), "layer order table readable");
  std::vector<int> bg1;
  std::vector<int> bg2;
  std::string line;
  while (std::getline(file, line)) {
    std::stringstream fields(line);
    std::vector<int> values;
    std::string word;
    bool numeric = true;
    while (fields >> word) {
      numeric = numeric && word.find_first_not_of("0123456789") ==
                               std::string::npos;
      if (numeric) {
        values.push_back(std::stoi(word));
      }
    }
    if (!numeric || values.size() < 2) {
      continue;
    }
    bg1.push_back(values[1]);
    if (values.size() == 3) {
      bg2.push_back(values[2]);
    }
  }
  check(bg1 == gdr::base_graph(1).layer_order, "BG1 layer order matches doc");
  check(bg2 == gdr::base_graph(2).layer_order, "BG2 layer order matches doc");
}

// bler sweep runs both decoders and reaches zero errors at high snr

void test_bler(const std::string& dir) {
  gdr::BlerConfig config;
  config.bg = 2;
  config.zc = 16;
  config.filler = 8;
  config.rate = 0.5;
  config.qm = 2;
  config.harq = true;
  config.iterations = 10;
  config.snr_db = {-6.0, 6.0};
  config.blocks = 40;
  const std::vector<gdr::BlerPoint> points = gdr::bler_sweep(config);
  check(points.size() == 2 && points[0].fixed_errors == 40 &&
            points[0].float_errors == 40,
        "bler sweep fails every block far below threshold");
  check(points.size() == 2 && points[1].fixed_errors == 0 &&
            points[1].float_errors == 0,
        "bler sweep decodes every block far above threshold");
  std::vector<gdr::BlerPoint> synthetic(2);
  synthetic[0].snr_db = 1.0;
  synthetic[0].blocks = 100;
  synthetic[0].fixed_errors = 50;
  synthetic[1].snr_db = 1.25;
  synthetic[1].blocks = 100;
  synthetic[1].fixed_errors = 1;
  double crossing = 0.0;
  check(gdr::bler_crossing(synthetic, true, crossing) &&
            std::fabs(crossing - (1.0 + 0.25 * std::log(5.0) / std::log(50.0))) < 1e-9,
        "bler crossing interpolates on a log scale");
  check(!gdr::bler_crossing(synthetic, false, crossing),
        "bler crossing needs a point at or above 10%");

  // the search starts far above threshold and walks down to it
  config.harq = false;
  config.blocks = 60;
  gdr::BlerSearch grid;
  grid.first = 8.0;
  grid.step = 1.0;
  grid.pilot_blocks = 30;
  grid.stop_errors = 20;
  const gdr::BlerCurve curve = gdr::bler_search(config, grid);
  check(curve.bracketed && curve.points.size() >= 2 &&
            curve.points.front().fixed_bler() >= 0.1 &&
            curve.points.back().fixed_bler() < 0.1 &&
            curve.points.back().float_bler() < 0.1 &&
            curve.points.front().snr_db < grid.first,
        "bler search brackets 10% below its first grid point");

  // finished points come back from the record
  config.record = dir + "/bler_record.txt";
  std::remove(config.record.c_str());
  const gdr::BlerPoint decoded = gdr::bler_point(config, 4.0, 20, 0);
  const gdr::BlerPoint again = gdr::bler_point(config, 4.0, 20, 0);
  check(!decoded.recorded && again.recorded && again.blocks == decoded.blocks &&
            again.fixed_errors == decoded.fixed_errors &&
            again.float_errors == decoded.float_errors &&
            again.plain_errors == decoded.plain_errors &&
            again.normalized_errors == decoded.normalized_errors,
        "bler record returns a finished point");
  check(!gdr::bler_point(config, 4.0, 30, 0).recorded,
        "bler record keys on the block limit");
  {
    std::ofstream record(config.record, std::ios::app);
    record << "2 0.500000 0 16 2 8 10 1 20 0 9.000 20 7 3 5 6\n";
  }
  const gdr::BlerPoint planted = gdr::bler_point(config, 9.0, 20, 0);
  check(planted.recorded && planted.fixed_errors == 7 && planted.float_errors == 3 &&
            planted.plain_errors == 5 && planted.normalized_errors == 6,
        "bler record is read, not decoded again");

  // the information decoders leave the target's counts alone
  config.record.clear();
  gdr::BlerConfig target_only = config;
  target_only.information = false;
  bool same = true;
  int errors = 0;
  for (double snr : {0.0, 1.0, 2.0}) {
    const gdr::BlerPoint full = gdr::bler_point(config, snr, 40, 0);
    const gdr::BlerPoint bare = gdr::bler_point(target_only, snr, 40, 0);
    same = same && full.has_information() && !bare.has_information() &&
           bare.blocks == full.blocks && bare.fixed_errors == full.fixed_errors &&
           bare.float_errors == full.float_errors;
    errors += full.fixed_errors + full.float_errors;
  }
  check(same && errors > 0, "bler counts of model and reference without information decoders");

  const std::vector<double> range = gdr::parse_snr_range("0.5:0.25:3.0");
  check(range.size() == 11 && std::fabs(range.back() - 3.0) < 1e-9,
        "snr range parse");
}

// parser checks, sequence and HARQ decisions on hand-built descriptors

gdr::Descriptor valid_descriptor() {
  gdr::Descriptor d;
  d.bg = 1;
  d.zc = 384;
  d.qm = 2;
  d.rv = 0;
  d.e = 12000;
  d.ncb = 25344;
  d.filler = 24;
  d.tbs = 8400;
  d.cb_count = 1;
  d.cb_index = 0;
  d.harq_en = true;
  d.et_en = true;
  d.iter_limit = 8;
  return d;
}

std::vector<int8_t> llrs_for(const gdr::Descriptor& d) {
  std::vector<int8_t> llrs(d.e);
  for (size_t i = 0; i < llrs.size(); i++) {
    llrs[i] = static_cast<int8_t>((i * 37) % 61) - 30;
  }
  return llrs;
}

void test_parser() {
  struct Case {
    const char* name;
    std::function<void(gdr::Descriptor&, gdr::QueueConfig&)> edit;
    int status;
  };
  const std::vector<Case> cases = {
      {"valid", [](gdr::Descriptor&, gdr::QueueConfig&) {}, gdr::kStOk},
      {"zc not a lifting size",
       [](gdr::Descriptor& d, gdr::QueueConfig&) { d.zc = 17; },
       gdr::kStErrZc},
      {"zc above lanes",
       [](gdr::Descriptor&, gdr::QueueConfig& c) { c.lanes = 96; },
       gdr::kStErrZc},
      {"qm 3", [](gdr::Descriptor& d, gdr::QueueConfig&) { d.qm = 3; },
       gdr::kStErrQm},
      {"zc before qm",
       [](gdr::Descriptor& d, gdr::QueueConfig&) {
         d.zc = 17;
         d.qm = 3;
       },
       gdr::kStErrZc},
      {"256 code blocks on bg2",
       [](gdr::Descriptor& d, gdr::QueueConfig&) {
         d.bg = 2;
         d.tbs = 973064;
       },
       gdr::kStErrBg},
      {"a not a multiple of 8",
       [](gdr::Descriptor& d, gdr::QueueConfig&) { d.tbs = 8401; },
       gdr::kStErrFiller},
      {"wrong c", [](gdr::Descriptor& d, gdr::QueueConfig&) { d.cb_count = 2; },
       gdr::kStErrFiller},
      {"wrong f", [](gdr::Descriptor& d, gdr::QueueConfig&) { d.filler = 48; },
       gdr::kStErrFiller},
      {"zc not the smallest",
       [](gdr::Descriptor& d, gdr::QueueConfig&) {
         d.tbs = 1000;
         d.zc = 52;
         d.filler = 128;
         d.ncb = 66 * 52;
       },
       gdr::kStErrFiller},
      {"ncb below the core",
       [](gdr::Descriptor& d, gdr::QueueConfig&) { d.ncb = 24 * 384 - 1; },
       gdr::kStErrNcb},
      {"ncb above n",
       [](gdr::Descriptor& d, gdr::QueueConfig&) { d.ncb = 25345; },
       gdr::kStErrNcb},
      {"ncb before e",
       [](gdr::Descriptor& d, gdr::QueueConfig&) {
         d.ncb = 25345;
         d.e = 0;
       },
       gdr::kStErrNcb},
      {"e zero", [](gdr::Descriptor& d, gdr::QueueConfig&) { d.e = 0; },
       gdr::kStErrE},
      {"e not a multiple of qm",
       [](gdr::Descriptor& d, gdr::QueueConfig&) { d.e = 12001; },
       gdr::kStErrE},
      {"e above 32 spans",
       [](gdr::Descriptor& d, gdr::QueueConfig& c) {
         d.ncb = 24 * 384;
         d.e = 32 * (d.ncb - d.filler) + 2;
         c.pool_share_pages = 512;
       },
       gdr::kStErrE},
      {"e above the pool share",
       [](gdr::Descriptor& d, gdr::QueueConfig& c) {
         c.pool_share_pages = 5;
         d.e = 5 * 2048 + 2;
       },
       gdr::kStErrE},
      {"e at the pool share",
       [](gdr::Descriptor& d, gdr::QueueConfig& c) {
         c.pool_share_pages = 5;
         d.e = 5 * 2048;
       },
       gdr::kStOk},
      {"iteration limit zero",
       [](gdr::Descriptor& d, gdr::QueueConfig&) { d.iter_limit = 0; },
       gdr::kStErrIter},
      {"iteration cap zero",
       [](gdr::Descriptor&, gdr::QueueConfig& c) { c.iter_cap = 0; },
       gdr::kStErrIter},
      {"unaligned address in the look-aside build",
       [](gdr::Descriptor& d, gdr::QueueConfig& c) {
         c.look_aside = true;
         d.out_addr = 0x1010;
       },
       gdr::kStErrAddr},
      {"unaligned address in the inline build",
       [](gdr::Descriptor& d, gdr::QueueConfig&) { d.llr_addr = 0x1008; },
       gdr::kStOk},
  };
  for (const Case& c : cases) {
    gdr::Descriptor d = valid_descriptor();
    gdr::QueueConfig config;
    c.edit(d, config);
    check(gdr::check_descriptor(d, config, true) == c.status,
          std::string("parser ") + c.name);
  }
  check(gdr::check_descriptor(valid_descriptor(), gdr::QueueConfig(), false) ==
            gdr::kStErrCbSeq,
        "parser sequence failure");
}

void test_queue_rules() {
  gdr::HarqStore harq;
  harq.set_quota(0, 20);
  gdr::QueueModel model(0, harq);
  int ring = 0;

  // sequence: index 1 with nothing in progress, then a three-block block
  gdr::Descriptor d = valid_descriptor();
  d.tbs = 25104;
  d.cb_count = 3;
  d.filler = 48;
  d.e = 12000;
  d.cb_index = 1;
  check(model.push(d, llrs_for(d), ring++).cpl.status == gdr::kStErrCbSeq,
        "sequence index 1 first");
  d.cb_index = 0;
  check(model.push(d, llrs_for(d), ring++).cpl.status == gdr::kStOk,
        "sequence index 0");
  d.cb_index = 2;
  check(model.push(d, llrs_for(d), ring++).cpl.status == gdr::kStErrCbSeq,
        "sequence skips index 1");
  gdr::JobHints bus;
  bus.desc_bus_error = true;
  d.cb_index = 1;
  check(model.push(d, llrs_for(d), ring++, bus).cpl.status ==
            gdr::kStErrDescBus,
        "descriptor bus error");
  d.cb_index = 1;
  d.e = 12001;
  check(model.push(d, llrs_for(d), ring++).cpl.status == gdr::kStErrE,
        "malformed block in sequence");
  d.e = 12000;
  d.cb_index = 2;
  const gdr::QueueStep last = model.push(d, llrs_for(d), ring++);
  check(last.cpl.status == gdr::kStOk && last.cpl.tb_last &&
            !last.cpl.tb_crc_ok && !last.writes_output,
        "sequence advanced over the malformed block, which abandons it");

  // llr errors follow the parser status
  gdr::JobHints pool;
  pool.llr_error = gdr::kStErrPool;
  d = valid_descriptor();
  d.harq_proc = 1;
  check(model.push(d, llrs_for(d), ring++, pool).cpl.status ==
            gdr::kStErrPool,
        "pool overrun");
  std::vector<int8_t> short_llrs(d.e - 1, 1);
  check(model.push(d, short_llrs, ring++).cpl.status == gdr::kStErrLlrCount,
        "llr count");
  gdr::Descriptor bad = d;
  bad.qm = 5;
  check(model.push(bad, short_llrs, ring++, pool).cpl.status ==
            gdr::kStErrQm,
        "parser status before llr errors");

  // harq actions on a fresh queue, 10 pages per block, quota 20
  gdr::HarqStore harq_store;
  harq_store.set_quota(1, 20);
  gdr::QueueModel queue_one(1, harq_store);
  gdr::Descriptor h = valid_descriptor();
  h.harq_proc = 2;
  h.tbs = 25104;
  h.cb_count = 3;
  h.filler = 48;
  std::vector<gdr::HarqAction> actions;
  std::vector<bool> stored;
  for (int index = 0; index < 3; index++) {
    h.cb_index = index;
    const gdr::QueueStep step = queue_one.push(h, llrs_for(h), ring++);
    actions.push_back(step.job.action);
    stored.push_back(step.cpl.harq_stored);
  }
  check(actions[0] == gdr::HarqAction::kAppend &&
            actions[1] == gdr::HarqAction::kAppend &&
            actions[2] == gdr::HarqAction::kNone && stored[0] && stored[1] &&
            !stored[2],
        "append until the quota is used");
  check(harq_store.pages_used(1) == 20 && harq_store.process(1, 2).stored() == 2,
        "pages held after appends");
  h.rv = 2;
  for (int index = 0; index < 3; index++) {
    h.cb_index = index;
    actions[index] = queue_one.push(h, llrs_for(h), ring++).job.action;
  }
  check(actions[0] == gdr::HarqAction::kCombine &&
            actions[1] == gdr::HarqAction::kCombine &&
            actions[2] == gdr::HarqAction::kNone,
        "combine below S, none above");

  h.cb_index = 0;
  h.ncb = 24000;
  check(queue_one.push(h, llrs_for(h), ring++).cpl.status == gdr::kStErrHarqGeom,
        "geometry change is malformed");
  check(harq_store.process(1, 2).stored() == 2, "geometry error changes nothing");

  h.ndi = true;
  const gdr::QueueStep fresh = queue_one.push(h, llrs_for(h), ring++);
  check(fresh.job.action == gdr::HarqAction::kAppend &&
            harq_store.process(1, 2).stored() == 1,
        "new data flushes the process");

  gdr::Descriptor off = h;
  off.harq_en = false;
  off.cb_index = 1;
  const gdr::QueueStep none = queue_one.push(off, llrs_for(off), ring++);
  check(none.job.action == gdr::HarqAction::kNone && !none.cpl.harq_stored &&
            harq_store.process(1, 2).stored() == 1,
        "harq disabled leaves the process");

  gdr::JobHints refused;
  refused.harq_stored = 0;
  h.cb_index = 1;
  check(queue_one.push(h, llrs_for(h), ring++, refused).job.action ==
            gdr::HarqAction::kNone,
        "refused reservation followed from the completion");

  // a passing block frees its process
  gdr::Descriptor clean = valid_descriptor();
  clean.harq_proc = 3;
  clean.e = 30000;
  gdr::CbGeometry geom = gdr::geometry_of(clean);
  std::vector<uint8_t> payload(8400);
  for (size_t i = 0; i < payload.size(); i++) {
    payload[i] = static_cast<uint8_t>((i * 7 + i / 3) & 1);
  }
  std::vector<uint8_t> info = payload;
  gdr::append_crc(info, gdr::tb_crc_type(8400));
  info.resize(geom.k(), 0);
  const std::vector<uint8_t> codeword = gdr::ldpc_encode(1, 384, info);
  const std::vector<int> walk =
      gdr::selection_walk(geom, 0, clean.e);
  std::vector<int8_t> tx(clean.e);
  const int symbols = clean.e / clean.qm;
  for (int m = 0; m < symbols; m++) {
    for (int i = 0; i < clean.qm; i++) {
      tx[i + m * clean.qm] = static_cast<int8_t>(
          codeword[walk[i * symbols + m] + 2 * geom.zc] ? -20 : 20);
    }
  }
  harq_store.set_quota(1, 40);
  const gdr::QueueStep pass = queue_one.push(clean, tx, ring++);
  check(pass.cpl.tb_crc_ok && pass.cpl.cb_crc_ok &&
            pass.tb_bytes == gdr::pack_bits(payload, payload.size()),
        "clean block passes and delivers its payload");
  check(harq_store.process(1, 3).stored() == 0, "crc pass frees the process");
}

// vector files through the queue model: every transport block passes its
// CRC in some transmission, and a pass with every block converged delivers
// the transmitted payload. A block decoded from a transmission without
// systematic bits can come out all zero and still pass a zero-initialised
// CRC, so a pass alone proves nothing.

void test_vectors(const std::string& dir) {
  for (const char* name :
       {"bg1_z384_qm8_rv0rv2.bin", "bg2_single.bin", "multi_cb.bin",
        "crc16_small.bin", "qm_rv_sweep.bin", "limited_buffer.bin"}) {
    const gdr::VectorSet set = gdr::read_vectors(dir + "/vec/" + name);
    check(!set.jobs.empty(), std::string("vectors present ") + name);
    gdr::HarqStore harq;
    harq.set_quota(0, 1024);
    gdr::QueueModel model(0, harq);
    std::vector<int> passed(set.tbs.size(), 0);
    int ring_index = 0;
    bool converged = true;
    std::vector<uint8_t> chunks;
    for (const gdr::VecJob& job : set.jobs) {
      const gdr::QueueStep step = model.push(job.desc, job.llrs, ring_index++);
      if (job.desc.cb_index == 0) {
        chunks.clear();
      }
      check(step.writes_output && step.chunk_offset == chunks.size(),
            std::string(name) + " chunk offset");
      chunks.insert(chunks.end(), step.chunk.begin(), step.chunk.end());
      if (step.tb_done) {
        check(chunks == step.tb_bytes,
              std::string(name) + " chunks form the transport block");
      }
      converged = (job.desc.cb_index == 0 || converged) && step.cpl.converged;
      check(step.cpl.status == gdr::kStOk,
            std::string(name) + " job " + std::to_string(job.desc.tag) +
                " status " + std::to_string(step.cpl.status));
      if (step.tb_done && step.cpl.tb_crc_ok && converged) {
        const gdr::VecTransportBlock& block = set.tb(job.tb_id);
        check(step.tb_bytes == gdr::pack_bits(block.payload, block.a),
              std::string(name) + " payload of tb " +
                  std::to_string(job.tb_id));
        passed[job.tb_id]++;
      }
    }
    for (size_t t = 0; t < passed.size(); t++) {
      check(passed[t] > 0, std::string(name) + " tb " + std::to_string(t) +
                               " never passed its crc");
    }

    // write and read back
    const std::string copy = dir + "/vec/copy.bin";
    gdr::write_vectors(copy, set);
    const gdr::VectorSet again = gdr::read_vectors(copy);
    bool same = again.jobs.size() == set.jobs.size() &&
                again.tbs.size() == set.tbs.size() && again.seed == set.seed;
    for (size_t j = 0; same && j < set.jobs.size(); j++) {
      same = again.jobs[j].llrs == set.jobs[j].llrs &&
             gdr::pack_descriptor(again.jobs[j].desc) ==
                 gdr::pack_descriptor(set.jobs[j].desc);
    }
    for (size_t t = 0; same && t < set.tbs.size(); t++) {
      same = again.tbs[t].payload == set.tbs[t].payload;
    }
    check(same, std::string("vector write and read back ") + name);
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::string cases;
  std::string layer_doc;
  for (int i = 1; i + 1 < argc; i += 2) {
    const std::string option = argv[i];
    if (option == "--cases") {
      cases = argv[i + 1];
    } else if (option == "--layer-doc") {
      layer_doc = argv[i + 1];
    }
  }
  if (cases.empty() || layer_doc.empty()) {
    std::cerr << "usage: gdr_model_selftest --cases DIR --layer-doc FILE\n";
    return 2;
  }

  const std::vector<std::pair<std::string, std::function<void()>>> groups = {
      {"crc", [&] { test_crc(cases); }},
      {"segmentation", [&] { test_segmentation(cases); }},
      {"rate recovery", [&] { test_rate_recovery(cases); }},
      {"rate match", [&] { test_rate_match(cases); }},
      {"codewords", [&] { test_codewords(cases); }},
      {"fixed decoder", [&] { test_fixed_decoder(cases); }},
      {"harq", [&] { test_harq(cases); }},
      {"float decoder", [&] { test_float_decoder(cases); }},
      {"layer order", [&] { test_layer_order(layer_doc); }},
      {"bler", [&] { test_bler(cases); }},
      {"parser", [&] { test_parser(); }},
      {"queue rules", [&] { test_queue_rules(); }},
      {"vectors", [&] { test_vectors(cases); }},
  };
  for (const auto& group : groups) {
    try {
      group.second();
    } catch (const std::exception& error) {
      check(false, group.first + ": " + error.what());
    }
  }

  std::cout << "unit-model: " << checks << " checks, " << failures
            << " failures\n";
  return (failures == 0 && checks > 0) ? 0 : 1;
}
