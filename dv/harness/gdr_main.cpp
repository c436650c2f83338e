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

const char* kUsage =
    "usage: gdr_harness MODE [options]\n"
    "modes:\n"
    "  --list                         list the top-level tests of this build\n"
    "  --test NAME                    run one test\n"
    "  --vectors FILE                 decode a vector file against the model\n"
    "  --fair                         flood one queue and report shares and latency\n"
    "  --bler --model-only            BLER of the model against the float decoder\n"
    "  --throughput MIX               code blocks per 1,000 cycles (retx89, rate13, mixed)\n"
    "  --trace FIRST-LAST             with --throughput, print the core handshakes in those cycles\n"
    "options:\n"
    "  --seed N  --latency N  --backpressure P  --watchdog CYCLES  --verbose  --keep-going\n"
    "  --queues N  --weights W0,W1,...        (--vectors)\n"
    "  --flood-queue Q  --offered X  --blocks N  --iterations N   (--fair)\n"
    "  --snr FIRST:STEP:LAST  --blocks N  --bg B  --zc Z  --rate R  --qm Q  --harq\n"
    "  --iterations N  --threads N                                  (--bler)\n";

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
    } else if (arg == "--zc") {
      args.zc = std::stoi(value());
    } else if (arg == "--rate") {
      args.rate = std::stod(value());
    } else if (arg == "--qm") {
      args.qm = std::stoi(value());
    } else if (arg == "--harq") {
      args.harq = true;
    } else if (arg == "--iterations") {
      args.iterations = std::stoi(value());
      args.fair_iterations_set = true;
    } else if (arg == "--threads") {
      args.threads = std::stoi(value());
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

// SNR where the BLER falls through 10%, interpolated on a log scale
bool crossing(const std::vector<gdr::BlerPoint>& points, bool fixed, double& snr) {
  for (size_t i = 1; i < points.size(); i++) {
    const double a = fixed ? points[i - 1].fixed_bler() : points[i - 1].float_bler();
    double b = fixed ? points[i].fixed_bler() : points[i].float_bler();
    if (a >= 0.1 && b < 0.1) {
      // a point without errors counts as half an error
      b = std::max(b, 0.5 / std::max(points[i].blocks, 1));
      const double t = (std::log(a) - std::log(0.1)) / (std::log(a) - std::log(b));
      snr = points[i - 1].snr_db + t * (points[i].snr_db - points[i - 1].snr_db);
      return true;
    }
  }
  return false;
}

int run_bler(const Args& args) {
  if (!args.model_only) {
    std::fprintf(stderr, "--bler runs the C++ model only; add --model-only\n");
    return 2;
  }
  gdr::BlerConfig config;
  config.bg = args.bg;
  config.zc = args.zc;
  config.rate = args.rate;
  config.qm = args.qm;
  config.harq = args.harq;
  config.iterations = args.iterations;
  config.snr_db = gdr::parse_snr_range(args.snr);
  config.blocks = args.blocks > 0 ? args.blocks : 1000;
  config.seed = args.options.seed;
  config.threads = args.threads;
  std::printf("BG%d Zc %d rate %.3f Qm %d %s, %d iterations, %d blocks per point\n", config.bg,
              config.zc, config.rate, config.qm, config.harq ? "rv0+rv2" : "rv0", config.iterations,
              config.blocks);
  const std::vector<gdr::BlerPoint> points = gdr::bler_sweep(config);
  std::printf("es/n0_db  fixed_bler  float_bler\n");
  for (const gdr::BlerPoint& point : points) {
    std::printf("%8.2f  %10.5f  %10.5f\n", point.snr_db, point.fixed_bler(), point.float_bler());
  }
  double fixed = 0.0;
  double reference = 0.0;
  if (!crossing(points, true, fixed) || !crossing(points, false, reference)) {
    std::printf("10%% BLER is not crossed inside the sweep, so the gap cannot be measured\n");
    return 1;
  }
  const double gap = fixed - reference;
  const bool met = std::fabs(gap) <= 0.25;
  std::printf("10%% BLER at %.3f dB (model) and %.3f dB (float): gap %.3f dB, target within 0.25 dB: %s\n",
              fixed, reference, gap, met ? "met" : "missed");
  return met ? 0 : 1;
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
      status = run_throughput(*env, ThroughputRun{args.mix, args.blocks, args.trace_first, args.trace_last});
    }
  } catch (const TestFailure& failure) {
    status = 1;
    reason = failure.what();
  } catch (const std::exception& error) {
    status = 1;
    reason = std::string("harness error: ") + error.what();
  }
  if (env && env->sim().failures() != 0) {
    status = 1;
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
