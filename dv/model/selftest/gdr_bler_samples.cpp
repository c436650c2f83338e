#include <cstdio>
#include <cstdlib>
#include <vector>

#include "gdr_bler.h"

// Writes blocks of the BLER run as the float decoders see them, for
// check_reference.py. Each configuration is sampled near the point where the
// reference fails about half of its blocks.
int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: gdr_bler_samples FILE BLOCKS_PER_CONFIGURATION\n");
    return 2;
  }
  struct Item {
    int bg;
    double rate;
    bool harq;
    double snr_db;
  };
  const std::vector<Item> items = {{1, 1.0 / 3.0, false, -0.8}, {1, 3.0 / 4.0, false, 4.35},
                                   {2, 1.0 / 3.0, false, -0.7},  {2, 3.0 / 4.0, false, 4.4},
                                   {1, 3.0 / 4.0, true, -0.2},   {2, 3.0 / 4.0, true, -0.05},
                                   {1, 1.0 / 2.0, false, 1.45}};
  const int blocks = std::atoi(argv[2]);
  std::FILE* out = std::fopen(argv[1], "w");
  if (!out || blocks < 1) {
    std::fprintf(stderr, "cannot write %s\n", argv[1]);
    return 2;
  }
  std::fprintf(out, "%zu\n", items.size() * static_cast<size_t>(blocks));
  for (const Item& item : items) {
    gdr::BlerConfig config;
    config.bg = item.bg;
    config.rate = item.rate;
    config.harq = item.harq;
    for (int b = 0; b < blocks; b++) {
      const gdr::BlerSample sample =
          gdr::bler_sample(config, item.snr_db, 0x5a3b1e00u + static_cast<uint64_t>(b));
      std::fprintf(out, "%d %d %d %d %zu %d %zu %.17g\n", config.bg, config.zc, config.qm,
                   config.iterations, sample.info.size(), sample.e, sample.rvs.size(),
                   gdr::kReferenceOffset);
      for (size_t t = 0; t < sample.rvs.size(); t++) {
        std::fprintf(out, "%d", sample.rvs[t]);
        for (double llr : sample.llrs[t]) {
          std::fprintf(out, " %.17g", llr);
        }
        std::fprintf(out, "\n");
      }
      for (size_t i = 0; i < sample.info.size(); i++) {
        std::fputc('0' + sample.info[i], out);
      }
      std::fprintf(out, "\n");
      for (const std::vector<uint8_t>* hard :
           {&sample.reference_hard, &sample.plain_hard, &sample.normalized_hard}) {
        for (uint8_t bit : *hard) {
          std::fputc('0' + bit, out);
        }
        std::fprintf(out, "\n");
      }
    }
  }
  std::fclose(out);
  return 0;
}
