#include <cstdio>
#include <string>
#include <vector>

#include "gdr_latency.h"
#include "gdr_tests.h"

namespace gdr_tb {

namespace {

void require(TestBench& bench, bool condition, const std::string& what) {
  if (!condition) {
    bench.env.sim().fail(what);
  }
}

Transmission tx_at(const TransportBlock& tb, double rate, int qm, int rv, double snr_db) {
  Transmission tx;
  tx.rv = rv;
  tx.qm = qm;
  tx.e = e_for_rate(tb, rate, qm);
  tx.snr_db = snr_db;
  return tx;
}

// second model of the queue, fed each descriptor as posted
class Reference {
 public:
  Reference(Env& env, int queue) : store_(env.total_pages()), model_(queue, store_) {
    const QueueSetup& setup = env.queue_setup(queue);
    store_.set_quota(queue, setup.harq_quota);
    gdr::QueueModelConfig& config = model_.config();
    config.queue.lanes = env.lanes();
    config.queue.look_aside = env.look_aside();
    config.queue.iter_cap = setup.iter_cap;
    config.queue.pool_share_pages = setup.pool_share;
  }

  gdr::QueueStep push(const Job& job) { return model_.push(job.desc, job.llrs, job.ring_index & 0xffff); }

 private:
  gdr::HarqStore store_;
  gdr::QueueModel model_;
};

struct Posted {
  int id = -1;
  gdr::Completion want;
};

// one transmission of every code block, each with its own fields
std::vector<Posted> post_blocks(TestBench& bench, Reference& reference, int queue,
                                const TransportBlock& tb, const std::vector<Transmission>& txs,
                                const std::vector<JobFields>& fields) {
  Env& env = bench.env;
  std::vector<Posted> posted;
  for (int cb = 0; cb < tb.cb_count(); cb++) {
    const size_t index = static_cast<size_t>(cb);
    Posted entry;
    entry.id = env.submit(bench.make_job(queue, tb, cb, txs[index], fields[index]), false);
    entry.want = reference.push(env.job(entry.id)).cpl;
    posted.push_back(entry);
  }
  env.doorbell(queue);
  return posted;
}

void wait_posted(TestBench& bench, const std::vector<Posted>& posted) {
  Env& env = bench.env;
  const uint64_t limit = env.sim().cycle() + 2000000;
  for (const Posted& entry : posted) {
    while (!env.job(entry.id).done) {
      if (env.sim().cycle() >= limit) {
        env.sim().fail("job " + std::to_string(entry.id) + " did not complete");
      }
      env.step(16);
    }
  }
}

// completion fields against the reference, and the completion order of the block
void check_completions(TestBench& bench, const std::vector<Posted>& posted, const std::string& name) {
  Env& env = bench.env;
  for (size_t cb = 0; cb < posted.size(); cb++) {
    const Job& job = env.job(posted[cb].id);
    const gdr::Completion& seen = job.cpl;
    const gdr::Completion& want = posted[cb].want;
    const std::string where = name + " code block " + std::to_string(cb);
    require(bench, seen.status == want.status, where + ": status " + std::to_string(seen.status) +
                                                   ", the model gives " + std::to_string(want.status));
    require(bench, seen.cb_crc_ok == want.cb_crc_ok, where + ": CRC24B flag differs from the model");
    require(bench, seen.iterations == want.iterations,
            where + ": " + std::to_string(seen.iterations) + " iterations, the model gives " +
                std::to_string(want.iterations));
    require(bench, seen.harq_stored == want.harq_stored, where + ": HARQ-stored flag differs from the model");
    require(bench, seen.tb_last == want.tb_last, where + ": tb_last differs from the model");
    if (want.tb_last) {
      require(bench, seen.tb_crc_ok == want.tb_crc_ok, where + ": CRC24A flag differs from the model");
    }
    if (cb > 0) {
      require(bench, job.completed >= env.job(posted[cb - 1].id).completed,
              where + " completed before the block ahead of it");
    }
  }
}

struct DoneEvent {
  int cb = 0;
  int engine = -1;
  uint64_t done = 0;
};

// engine done events of one transmission, in the order they came
std::vector<DoneEvent> done_order(TestBench& bench, const std::vector<Posted>& posted,
                                  const std::string& name) {
  Env& env = bench.env;
  LatencyLog& log = LatencyLog::instance();
  std::vector<DoneEvent> events;
  for (size_t cb = 0; cb < posted.size(); cb++) {
    const Job& job = env.job(posted[cb].id);
    LatencyMarks marks;
    const bool complete = log.take(job.queue, job.ring_index, marks) && marks.engine >= 0;
    require(bench, complete, name + " code block " + std::to_string(cb) +
                                 " has no dispatch, start and done events from the scheduler");
    require(bench, !complete || marks.done <= job.completed,
            name + " code block " + std::to_string(cb) + " completed before its engine was done");
    DoneEvent event;
    event.cb = static_cast<int>(cb);
    event.engine = marks.engine;
    event.done = marks.done;
    size_t at = events.size();
    while (at > 0 && events[at - 1].done > event.done) {
      at--;
    }
    events.insert(events.begin() + static_cast<long>(at), event);
  }
  std::printf("%s done order:", name.c_str());
  for (const DoneEvent& event : events) {
    std::printf(" cb%d (engine %d, cycle %llu)", event.cb, event.engine,
                static_cast<unsigned long long>(event.done));
  }
  std::printf("\n");
  return events;
}

// the last block runs one iteration under noise and fails CRC24B, while block
// 0 runs 31 iterations with early termination off, so the last block is done
// first when the two share no engine
std::vector<Posted> post_reversed(TestBench& bench, Reference& reference, int queue,
                                  const TransportBlock& tb, int proc) {
  const int last = tb.cb_count() - 1;
  std::vector<Transmission> txs;
  std::vector<JobFields> fields;
  for (int cb = 0; cb <= last; cb++) {
    JobFields job;
    job.harq_proc = proc;
    if (cb == 0) {
      job.et_en = false;
      job.iter_limit = 31;
    } else if (cb == last) {
      job.iter_limit = 1;
    }
    fields.push_back(job);
    txs.push_back(tx_at(tb, 0.8, 2, 0, cb == last ? -3.0 : 100.0));
  }
  return post_blocks(bench, reference, queue, tb, txs, fields);
}

void check_reversed(TestBench& bench, const std::vector<Posted>& posted, const std::string& name) {
  Env& env = bench.env;
  const size_t last = posted.size() - 1;

  // the scenario as the model decodes it
  for (size_t cb = 0; cb < last; cb++) {
    require(bench, posted[cb].want.status == gdr::kStOk && posted[cb].want.cb_crc_ok,
            name + ": the model does not pass code block " + std::to_string(cb));
  }
  require(bench, posted[last].want.status == gdr::kStOk && !posted[last].want.cb_crc_ok &&
                     posted[last].want.iterations == 1,
          name + ": the model does not fail the last code block after one iteration");
  require(bench, posted[last].want.tb_last && !posted[last].want.tb_crc_ok,
          name + ": the model does not fail the transport block");
  for (const Posted& entry : posted) {
    require(bench, entry.want.harq_stored, name + ": the model does not store every code block");
  }

  check_completions(bench, posted, name);

  // reverse order reached: the last block done first, on the other engine
  const std::vector<DoneEvent> order = done_order(bench, posted, name);
  if (order.size() != posted.size()) {
    return;
  }
  int first_engine = -1;
  int last_engine = -1;
  uint64_t first_done = 0;
  uint64_t last_done = 0;
  for (const DoneEvent& event : order) {
    if (event.cb == 0) {
      first_engine = event.engine;
      first_done = event.done;
    }
    if (event.cb == static_cast<int>(last)) {
      last_engine = event.engine;
      last_done = event.done;
    }
  }
  require(bench, last_done < first_done,
          name + ": the last code block was not done before code block 0, so the reverse order was "
                 "not reached");
  require(bench, last_engine != first_engine,
          name + ": the last code block ran on the engine of code block 0");
  require(bench, order.back().cb == 0, name + ": code block 0 was not the last one done");

  // every later completion waited for block 0
  for (size_t cb = 1; cb <= last; cb++) {
    require(bench, env.job(posted[cb].id).completed >= first_done,
            name + " code block " + std::to_string(cb) + " completed before code block 0 was done");
  }
}

// failing last blocks done ahead of their transport blocks, then rv2 of both
void test_tb_reverse(TestBench& bench) {
  Env& env = bench.env;
  env.start();
  env.setup_queue(0, QueueSetup());
  LatencyLog& log = LatencyLog::instance();
  log.attach(&env.sim());
  log.clear();
  Reference reference(env, 0);

  // three blocks of BG1, the middle one short and passing
  const TransportBlock& bg1 = bench.tb_for_zc(1, 384, 3);
  const std::vector<Posted> first = post_reversed(bench, reference, 0, bg1, 4);
  wait_posted(bench, first);
  check_reversed(bench, first, "BG1 C=3");

  // two blocks of BG2
  const TransportBlock& bg2 = bench.tb_for_zc(2, 384, 2);
  const std::vector<Posted> second = post_reversed(bench, reference, 0, bg2, 5);
  wait_posted(bench, second);
  check_reversed(bench, second, "BG2 C=2");

  // rv2 of both blocks, combined with the stored soft bits
  const TransportBlock* tbs[] = {&bg1, &bg2};
  const int procs[] = {4, 5};
  const char* const names[] = {"BG1 C=3 rv2", "BG2 C=2 rv2"};
  for (int round = 0; round < 2; round++) {
    const TransportBlock& tb = *tbs[round];
    std::vector<Transmission> txs(static_cast<size_t>(tb.cb_count()), tx_at(tb, 0.8, 2, 2, 100.0));
    JobFields fields;
    fields.harq_proc = procs[round];
    fields.iter_limit = 16;
    std::vector<JobFields> all(static_cast<size_t>(tb.cb_count()), fields);
    const std::vector<Posted> retx = post_blocks(bench, reference, 0, tb, txs, all);
    wait_posted(bench, retx);
    require(bench, retx.back().want.tb_last && retx.back().want.tb_crc_ok,
            std::string(names[round]) + ": the model does not pass the combined transport block");
    check_completions(bench, retx, names[round]);
    done_order(bench, retx, names[round]);
  }
  bench.finish();
}

}  // namespace

std::vector<TestCase> reverse_tests() {
  return {
      {"tb_reverse", "a transport block whose failing last block is done before the blocks ahead of it",
       true, true, test_tb_reverse},
  };
}

}  // namespace gdr_tb
