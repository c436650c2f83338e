#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "gdr_env.h"
#include "gdr_tests.h"
#include "verilated.h"

using namespace gdr_tb;

namespace {

// the BLER target: fixed point within this of the float reference at 10%
constexpr double kBlerGap = 0.25;

const char* kUsage =
    "usage: gdr_harness MODE [options]\n"
    "modes:\n"
    "  --list                         list the top-level tests of this build\n"
    "  --test NAME                    run one test\n"
    "  --vectors FILE                 decode a vector file against the model\n"
    "  --fair                         flood one queue and report shares and latency\n"
    "  --bler --model-only            BLER of the model against the float decoder, every\n"
    "                                 configuration of the target unless --bg, --rate,\n"
    "                                 --qm or --harq picks one\n"
    "  --throughput MIX               code blocks per 1,000 cycles (retx89, retx13, rate13, mixed)\n"
    "  --trace FIRST-LAST             with --throughput, print the core handshakes in those cycles\n"
    "options:\n"
    "  --seed N  --latency N  --backpressure P  --watchdog CYCLES  --verbose  --keep-going\n"
    "  --queues N  --weights W0,W1,...        (--vectors)\n"
    "  --weights W0,W1,...  --blocks N        (--throughput, one weight per queue of the mix,\n"
    "                                          retx13 takes one queue per weight)\n"
    "  --flood-queue Q  --offered X  --blocks N  --iterations N  --no-flood   (--fair)\n"
    "  --snr FIRST:STEP:LAST  --blocks N  --bg B  --zc Z  --rate R  --qm Q  --harq  --search\n"
    "  --iterations N  --threads N  --gap-limit DB  --points FILE  --target-only   (--bler)\n";

struct Args {
  std::string mode;
  std::string test;
  std::string vectors;
  std::string mix;
  Options options;
  int queues = 1;
  std::vector<int> weights;
  FairRun fair;
  bool fair_iterations_set = false;
  bool model_only = false;
  std::string snr = "0.5:0.25:3.0";
  int blocks = -1;
  uint64_t trace_first = 0;
  uint64_t trace_last = 0;
  int bg = 1;
  int zc = 384;
  double rate = 0.5;
  int qm = 2;
  bool harq = false;
  int iterations = 8;
  int threads = 0;
  bool bler_single = false;
  bool bler_search = false;
  double gap_limit = kBlerGap;
  std::string points;
  bool target_only = false;
};

bool parse(int argc, char** argv, Args& args) {
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        throw std::invalid_argument(arg + " needs a value");
      }
      return argv[++i];
    };
    if (arg == "--list" || arg == "--fair" || arg == "--bler") {
      args.mode = arg.substr(2);
    } else if (arg == "--test") {
      args.mode = "test";
      args.test = value();
    } else if (arg == "--vectors") {
      args.mode = "vectors";
      args.vectors = value();
    } else if (arg == "--throughput") {
      args.mode = "throughput";
      args.mix = value();
    } else if (arg == "--model-only") {
      args.model_only = true;
    } else if (arg == "--seed") {
      args.options.seed = std::stoull(value());
    } else if (arg == "--latency") {
      args.options.latency = std::stoi(value());
    } else if (arg == "--backpressure") {
      args.options.backpressure = std::stod(value());
    } else if (arg == "--watchdog") {
      args.options.watchdog = std::stoull(value());
    } else if (arg == "--verbose") {
      args.options.verbose = true;
    } else if (arg == "--keep-going") {
      args.options.keep_going = true;
    } else if (arg == "--queues") {
      args.queues = std::stoi(value());
    } else if (arg == "--weights") {
      std::stringstream list(value());
      std::string item;
      while (std::getline(list, item, ',')) {
        args.weights.push_back(std::stoi(item));
      }
    } else if (arg == "--flood-queue") {
      args.fair.flood_queue = std::stoi(value());
    } else if (arg == "--no-flood") {
      args.fair.flood_off = true;
    } else if (arg == "--offered") {
      args.fair.offered = std::stod(value());
    } else if (arg == "--trace") {
      const std::string window = value();
      const size_t dash = window.find('-');
      args.trace_first = std::stoull(window.substr(0, dash));
      args.trace_last = dash == std::string::npos ? args.trace_first : std::stoull(window.substr(dash + 1));
    } else if (arg == "--blocks") {
      args.blocks = std::stoi(value());
    } else if (arg == "--snr") {
      args.snr = value();
    } else if (arg == "--bg") {
      args.bg = std::stoi(value());
      args.bler_single = true;
    } else if (arg == "--zc") {
      args.zc = std::stoi(value());
    } else if (arg == "--rate") {
      args.rate = std::stod(value());
      args.bler_single = true;
    } else if (arg == "--qm") {
      args.qm = std::stoi(value());
      args.bler_single = true;
    } else if (arg == "--search") {
      args.bler_search = true;
    } else if (arg == "--harq") {
      args.harq = true;
      args.bler_single = true;
    } else if (arg == "--iterations") {
      args.iterations = std::stoi(value());
      args.fair_iterations_set = true;
    } else if (arg == "--threads") {
      args.threads = std::stoi(value());
    } else if (arg == "--gap-limit") {
      args.gap_limit = std::stod(value());
    } else if (arg == "--points") {
      args.points = value();
    } else if (arg == "--target-only") {
      args.target_only = true;
    } else if (arg.rfind("+verilator", 0) == 0) {
      continue;
    } else {
      throw std::invalid_argument("unknown option " + arg);
    }
  }
  if (args.options.latency < 0 || args.options.backpressure < 0.0 ||
      args.options.backpressure >= 1.0) {
    throw std::invalid_argument("latency must be positive and backpressure below 1");
  }
  if (args.queues < 1 || args.queues > kQueues) {
    throw std::invalid_argument("--queues takes 1 to 16");
  }
  return true;
}

struct BlerRow {
  std::string name;
  bool measured = false;
  double fixed = 0.0;
  double reference = 0.0;
  bool plain_measured = false;
  double plain = 0.0;
  bool normalized_measured = false;
  double normalized = 0.0;
};

void print_points(const std::vector<gdr::BlerPoint>& points, const char* kind) {
  for (const gdr::BlerPoint& point : points) {
    char information[48] = "     -       -          -          -";
    if (point.has_information()) {
      std::snprintf(information, sizeof(information), "%6d  %6d  %9.5f  %9.5f",
                    point.plain_errors, point.normalized_errors, point.plain_bler(),
                    point.normalized_bler());
    }
    std::printf("%8.2f  %6d  %6d  %6d  %9.5f  %9.5f  %s  %s%s\n", point.snr_db, point.blocks,
                point.fixed_errors, point.float_errors, point.fixed_bler(), point.float_bler(),
                information, kind, point.recorded ? " recorded" : "");
  }
}

BlerRow measure(const gdr::BlerConfig& config, const std::string& name, bool search,
                const gdr::BlerSearch& grid) {
  std::printf("%s, Zc %d, Qm %d, %d iterations, %d blocks per point\n", name.c_str(), config.zc,
              config.qm, config.iterations, config.blocks);
  std::printf("es/n0_db  blocks   model     oms model_bler   oms_bler     pms     nms   "
              "pms_bler   nms_bler\n");
  std::vector<gdr::BlerPoint> points;
  if (search) {
    const gdr::BlerCurve curve = gdr::bler_search(config, grid);
    print_points(curve.pilot, "pilot");
    print_points(curve.points, "full");
    points = curve.points;
  } else {
    points = gdr::bler_sweep(config);
    print_points(points, "full");
  }
  BlerRow row;
  row.name = name;
  row.measured = gdr::bler_crossing(points, gdr::BlerDecoder::kModel, row.fixed) &&
                 gdr::bler_crossing(points, gdr::BlerDecoder::kReference, row.reference);
  row.plain_measured = gdr::bler_crossing(points, gdr::BlerDecoder::kPlain, row.plain);
  row.normalized_measured =
      gdr::bler_crossing(points, gdr::BlerDecoder::kNormalized, row.normalized);
  std::fflush(stdout);
  return row;
}

std::string rate_name(double rate) {
  const int fractions[][2] = {{1, 3}, {1, 2}, {2, 3}, {3, 4}, {5, 6}, {8, 9}};
  for (const auto& fraction : fractions) {
    if (std::fabs(rate - static_cast<double>(fraction[0]) / fraction[1]) < 1e-6) {
      return std::to_string(fraction[0]) + "/" + std::to_string(fraction[1]);
    }
  }
  char text[16];
  std::snprintf(text, sizeof(text), "%.3f", rate);
  return text;
}

// The full target run searches along the grid of --snr for each configuration,
// because the 10% points of rate 1/3, rate 3/4 and combining lie outside any one
// range. A single configuration runs every point of --snr, or searches with --search.
int run_bler(const Args& args) {
  if (!args.model_only) {
    std::fprintf(stderr, "--bler runs the C++ model only; add --model-only\n");
    return 2;
  }
  gdr::BlerConfig base;
  base.zc = args.zc;
  base.qm = args.qm;
  base.iterations = args.iterations;
  base.snr_db = gdr::parse_snr_range(args.snr);
  base.blocks = args.blocks > 0 ? args.blocks : 1000;
  base.seed = args.options.seed;
  base.threads = args.threads;
  base.record = args.points;
  base.information = !args.target_only;

  struct Item {
    int bg;
    double rate;
    bool harq;
  };
  std::vector<Item> items;
  if (args.bler_single) {
    items.push_back({args.bg, args.rate, args.harq});
  } else {
    items = {{1, 1.0 / 3.0, false}, {1, 3.0 / 4.0, false}, {2, 1.0 / 3.0, false},
             {2, 3.0 / 4.0, false}, {1, 3.0 / 4.0, true},  {2, 3.0 / 4.0, true},
             {1, 1.0 / 2.0, false}};
  }
  gdr::BlerSearch grid;
  grid.first = base.snr_db.front();
  grid.step = base.snr_db.size() > 1 ? base.snr_db[1] - base.snr_db[0] : 0.25;
  grid.pilot_blocks = std::max(1, std::min(200, base.blocks / 20));
  grid.stop_errors = std::max(1, base.blocks / 10);

  std::vector<BlerRow> rows;
  for (const Item& item : items) {
    gdr::BlerConfig config = base;
    config.bg = item.bg;
    config.rate = item.rate;
    config.harq = item.harq;
    const std::string name = "BG" + std::to_string(item.bg) + " rate " + rate_name(item.rate) +
                             (item.harq ? " rv0+rv2" : " rv0");
    rows.push_back(measure(config, name, !args.bler_single || args.bler_search, grid));
    std::printf("\n");
  }

  std::printf("reference: py3gpp 0.6.0 nrLDPCDecode 'Offset min-sum' with Offset %.3f subtracted "
              "from both minima, which py3gpp itself omits\n",
              gdr::kReferenceOffset);
  if (args.target_only) {
    std::printf("information: plain and normalized min-sum not decoded (--target-only)\n");
  } else {
    std::printf("information, no target: gaps to 'Normalized min-sum' (scaling %.2f) and to "
                "plain min-sum ('Layered belief propagation', and 'Offset min-sum' as py3gpp "
                "0.6.0 runs it)\n",
                base.normalized_scale);
  }
  std::printf("10%% BLER (Es/N0, dB), target: model within %.2f dB of the reference\n", kBlerGap);
  std::printf("%-22s  %8s  %9s  %7s  %-6s  %7s  %7s\n", "configuration", "model", "reference",
              "gap", "target", "nms_gap", "pms_gap");
  const bool judged = args.gap_limit == kBlerGap;
  bool pass = true;
  for (const BlerRow& row : rows) {
    if (!row.measured) {
      std::printf("%-22s  10%% BLER not crossed, gap not measured\n", row.name.c_str());
      pass = false;
      continue;
    }
    const double gap = row.fixed - row.reference;
    char normalized[16] = "-";
    if (row.normalized_measured) {
      std::snprintf(normalized, sizeof(normalized), "%+7.3f", row.fixed - row.normalized);
    }
    char plain[16] = "-";
    if (row.plain_measured) {
      std::snprintf(plain, sizeof(plain), "%+7.3f", row.fixed - row.plain);
    }
    std::printf("%-22s  %8.3f  %9.3f  %+7.3f  %-6s  %7s  %7s\n", row.name.c_str(), row.fixed,
                row.reference, gap,
                judged ? (std::fabs(gap) <= kBlerGap ? "met" : "missed") : "-", normalized,
                plain);
    pass = pass && std::fabs(gap) <= args.gap_limit;
  }
  if (args.gap_limit != kBlerGap) {
    std::printf("run checked against a gap limit of %.2f dB, not the target\n", args.gap_limit);
  }
  std::printf("%s\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}

int list_tests(Variant variant) {
  for (const TestCase& test : test_registry()) {
    const bool runs = variant == Variant::kLookAside ? test.look_aside : test.inline_build;
    if (runs) {
      std::printf("%-20s %s\n", test.name.c_str(), test.summary.c_str());
    }
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Args args;
  try {
    parse(argc, argv, args);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "%s\n%s", error.what(), kUsage);
    return 2;
  }
  if (args.mode.empty()) {
    std::fprintf(stderr, "%s", kUsage);
    return 2;
  }
  if (args.mode == "bler") {
    try {
      return run_bler(args);
    } catch (const std::exception& error) {
      std::fprintf(stderr, "BLER run failed: %s\n", error.what());
      return 1;
    }
  }

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  // random initial state, seeded from the run
  context->randReset(2);
  context->randSeed(static_cast<int>(args.options.seed & 0x7fffffff));
  std::unique_ptr<Dut> dut = make_dut(context.get());
  if (args.mode == "list") {
    return list_tests(dut->variant());
  }

  const TestCase* test = nullptr;
  if (args.mode == "test") {
    test = find_test(args.test);
    if (test == nullptr) {
      std::fprintf(stderr, "no test named %s (see --list)\n", args.test.c_str());
      return 2;
    }
    const bool runs = dut->variant() == Variant::kLookAside ? test->look_aside : test->inline_build;
    if (!runs) {
      std::fprintf(stderr, "test %s does not apply to %s\n", args.test.c_str(), dut->name());
      return 2;
    }
  }

  const auto begin = std::chrono::steady_clock::now();
  int status = 0;
  std::string reason;
  std::unique_ptr<Env> env;
  try {
    env.reset(new Env(*dut, context.get(), args.options));
    env->sim().set_watchdog(args.options.watchdog != 0 ? args.options.watchdog : 50000000);
    if (args.mode == "test") {
      TestBench bench(*env);
      test->run(bench);
    } else if (args.mode == "vectors") {
      status = run_vectors(*env, VectorRun{args.vectors, args.queues, args.weights});
    } else if (args.mode == "fair") {
      FairRun run = args.fair;
      if (args.blocks > 0) {
        run.blocks = args.blocks;
      }
      if (args.fair_iterations_set) {
        run.iterations = args.iterations;
      }
      if (args.weights.size() > 0) {
        std::fprintf(stderr, "--fair uses weight 1 on every queue\n");
        return 2;
      }
      status = run_fair(*env, run);
    } else if (args.mode == "throughput") {
      status = run_throughput(*env,
                              ThroughputRun{args.mix, args.blocks, args.trace_first, args.trace_last, args.weights});
    }
  } catch (const TestFailure& failure) {
    status = 1;
    reason = failure.what();
  } catch (const std::exception& error) {
    status = 1;
    reason = std::string("harness error: ") + error.what();
  }
  std::string missed;
  if (env) {
    for (const std::string& check : env->sim().missed_checks()) {
      missed += (missed.empty() ? "" : ",") + check;
    }
  }
  if (env && (env->sim().failures() != 0 || !missed.empty())) {
    status = 1;
  }
  // a run that only missed measured figures names them, so the test runner can
  // hold them against its known failures
  if (reason.empty() && env && env->sim().failures() != 0) {
    reason = std::to_string(env->sim().failures()) + " failures";
  } else if (reason.empty() && !missed.empty()) {
    reason = "missed " + missed;
  } else if (reason.empty() && status != 0) {
    reason = "failed without a named check";
  }
  if (env) {
    for (int q = 0; q < kQueues; q++) {
      const QueueTotals& totals = env->totals(q);
      if (totals.completed == 0) {
        continue;
      }
      std::printf("queue %2d: %llu completions (%llu OK, %llu errors, %llu flushed, %llu lost), "
                  "%llu transport blocks compared, %llu HARQ refusals followed\n",
                  q, static_cast<unsigned long long>(totals.completed),
                  static_cast<unsigned long long>(totals.ok),
                  static_cast<unsigned long long>(totals.errors - totals.flushed),
                  static_cast<unsigned long long>(totals.flushed),
                  static_cast<unsigned long long>(totals.lost),
                  static_cast<unsigned long long>(totals.tbs_checked),
                  static_cast<unsigned long long>(totals.hint_overrides));
    }
  }
  dut->finish();

  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  const std::string name = args.mode == "test" ? args.test : args.mode;
  const unsigned long long cycles = env ? env->sim().cycle() : 0;
  std::printf("%s %s on %s, seed %llu: %llu cycles in %.1f s (%.0f cycles/s)%s%s\n",
              status == 0 ? "PASS" : "FAIL", name.c_str(), dut->name(),
              static_cast<unsigned long long>(args.options.seed), cycles, seconds,
              seconds > 0.0 ? cycles / seconds : 0.0, reason.empty() ? "" : ": ",
              reason.c_str());
  if (env && env->sim().assertion_failures() != 0) {
    std::printf("%d design assertion failures\n", env->sim().assertion_failures());
  }
  return status;
}
