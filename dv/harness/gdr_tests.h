#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "gdr_env.h"

namespace gdr_tb {

// HARQ and decoder fields of a posted transmission
struct JobFields {
  bool harq_en = true;
  int harq_proc = 0;
  bool ndi = false;
  bool et_en = true;
  int iter_limit = 8;
};

// State shared by the steps of one test
class TestBench {
 public:
  explicit TestBench(Env& env) : env(env), rng(env.options().seed * 7919 + 17) {}

  Env& env;
  Rng rng;

  // Largest lifting size the build supports, at most limit
  int max_zc(int limit = 384) const;
  const TransportBlock& new_tb(int bg, int a);
  // Transport block whose segmentation gives zc, or the nearest smaller one
  const TransportBlock& tb_for_zc(int bg, int zc, int cb_count = 1);

  Job make_job(int queue, const TransportBlock& tb, int cb, const Transmission& tx,
               const JobFields& fields);
  // Posts every code block of one transmission, one doorbell at the end
  std::vector<int> post_tb(int queue, const TransportBlock& tb, const Transmission& tx,
                           const JobFields& fields);
  void finish(uint64_t timeout = 4000000);

 private:
  std::deque<TransportBlock> tbs_;
  uint32_t next_tb_ = 1;
};

struct TestCase {
  std::string name;
  std::string summary;
  bool look_aside = true;
  bool inline_build = true;
  std::function<void(TestBench&)> run;
};

std::vector<TestCase>& test_registry();
// tests that reach coverage points the suite above misses
void add_cover_tests(std::vector<TestCase>& tests);
// tests written from the interface chapter, in gdr_tests_spec.cpp
std::vector<TestCase> spec_tests();
// tests of the dispatch order, estimate scale and placement margin, in gdr_tests_sched.cpp
std::vector<TestCase> sched_tests();
// transport blocks finishing in reverse order, in gdr_tests_reverse.cpp
std::vector<TestCase> reverse_tests();
// the HARQ-stored flag of flushed jobs, in gdr_tests_flush_flag.cpp
std::vector<TestCase> flush_flag_tests();
// flush of long HARQ chains beside another queue, in gdr_tests_harq_free.cpp
std::vector<TestCase> harq_free_tests();
// weighted engine-cycle shares and a head stuck at the iteration cap, in gdr_tests_share.cpp
std::vector<TestCase> share_tests();
// several transport blocks in flight per queue, in gdr_tests_deep.cpp
std::vector<TestCase> deep_tests();
// short input beats, a failing descriptor beat, one-entry completion rings and
// quantum cuts, in gdr_tests_defects.cpp
std::vector<TestCase> defect_tests();
// short input beats at chain-beat, page and share edges, in gdr_tests_stream_edges.cpp
std::vector<TestCase> stream_edge_tests();
// slot-limit, quota, iteration-cap and enable writes under traffic, in gdr_tests_config_writes.cpp
std::vector<TestCase> config_write_tests();
const TestCase* find_test(const std::string& name);

// Traffic runs of the command line
struct VectorRun {
  std::string path;
  int queues = 1;
  std::vector<int> weights;
};
int run_vectors(Env& env, const VectorRun& run);

struct FairRun {
  int flood_queue = 0;
  double offered = 4.0;
  int blocks = 2000;
  int queues = 8;
  int iterations = 8;
  bool flood_off = false;  // the flooding queue posts nothing
};
int run_fair(Env& env, const FairRun& run);

// decoded code blocks per 1,000 cycles for one job mix: retx89, retx13, rate13 or mixed
struct ThroughputRun {
  std::string mix;
  int blocks = 0;
  // core handshakes printed between these cycles, none when last is zero
  uint64_t trace_first = 0;
  uint64_t trace_last = 0;
  // one per queue of the mix, weight 1 on every queue when empty
  std::vector<int> weights;
};
int run_throughput(Env& env, const ThroughputRun& run);

}  // namespace gdr_tb
