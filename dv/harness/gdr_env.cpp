#include "gdr_env.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "gdr_regs.h"

#ifndef GDR_LANES
#define GDR_LANES 384
#endif

namespace gdr_tb {

namespace {

// host memory map of the look-aside build
constexpr uint64_t kDescRegion = 0x100000000ull;
constexpr uint64_t kDescStride = 0x800000ull;
constexpr uint64_t kCplRegion = 0x200000000ull;
constexpr uint64_t kCplStride = 0x100000ull;
constexpr uint64_t kLlrRegion = 0x400000000ull;
constexpr uint64_t kLlrRegionEnd = 0x440000000ull;
constexpr uint64_t kOutRegion = 0x800000000ull;
constexpr uint64_t kOutRegionEnd = 0x840000000ull;

// card memory of the look-aside build
constexpr uint64_t kHarqBase = 0x10000000ull;
constexpr int kLookAsidePages = 8192;
constexpr int kInlinePages = 1024;
constexpr uint64_t kHarqPageBytes = 2048;

constexpr uint8_t kPoison = 0xee;
constexpr uint32_t kTagBase = 0x5a000000u;

uint64_t round_up(uint64_t value, uint64_t unit) {
  return (value + unit - 1) / unit * unit;
}

std::string job_name(const Job& job) {
  std::ostringstream text;
  text << "job " << job.id << " (queue " << job.queue << " ring " << job.ring_index
       << " tag " << hex(job.desc.tag) << " bg" << job.desc.bg << " zc " << job.desc.zc
       << " cb " << job.desc.cb_index << "/" << job.desc.cb_count << " rv " << job.desc.rv
       << " qm " << job.desc.qm << " e " << job.desc.e << ")";
  return text.str();
}

}  // namespace

int Env::iteration_budget(int bg, int layers) {
  const int circulants = gdr::base_graph(bg).edges_in_rows(layers);
  return (148 * circulants + 127) / 128;
}

Env::Env(Dut& dut, VerilatedContext* context, const Options& options)
    : options_(options),
      sim_(dut, context),
      variant_(dut.variant()),
      lanes_(GDR_LANES),
      rng_(options.seed),
      setup_(kQueues),
      state_(kQueues),
      pending_(kQueues),
      expect_chunks_(kQueues),
      chunks_(kQueues),
      totals_(kQueues) {
  sim_.verbose = options.verbose;
  sim_.set_keep_going(options.keep_going);
  build_agents();
  clear_state();
}

Env::~Env() = default;

void Env::build_agents() {
  Dut& dut = sim_.dut();
  if (look_aside()) {
    regs_.reset(new AxilDriver(sim_, dut.axil, rng_.next()));

    AxiSlaveConfig host_config;
    host_config.name = "host master m0";
    host_config.read_latency = options_.latency;
    host_config.write_latency = options_.latency;
    host_config.backpressure = options_.backpressure;
    host_.reset(new AxiSlaveMem(sim_, dut.m0, host_memory_, host_config, rng_.next()));
    host_->on_read = [this](uint64_t addr, int beats, uint32_t resp) {
      on_host_read(addr, beats, resp);
    };
    host_->on_write = [this](const AxiWriteEvent& event) { on_host_write(event); };

    AxiSlaveConfig card_config = host_config;
    card_config.name = "card master m1";
    card_.reset(new AxiSlaveMem(sim_, dut.m1, card_memory_, card_config, rng_.next()));
    card_->on_read = [this](uint64_t, int, uint32_t resp) {
      if (resp != kRespOkay) {
        on_card_error(false);
      }
    };
    card_->on_write = [this](const AxiWriteEvent& event) {
      if (event.error) {
        on_card_error(true);
      }
    };
    sim_.add(regs_.get());
    sim_.add(host_.get());
    sim_.add(card_.get());
  } else {
    regs_.reset(new ApbDriver(sim_, dut.apb, rng_.next()));
    llr_.reset(new LlrSource(sim_, dut.llr, rng_.next()));
    out_.reset(new OutSink(sim_, dut.out, rng_.next()));
    llr_->gap = options_.backpressure;
    out_->backpressure = options_.backpressure;
    out_->on_chunk = [this](const OutChunk& chunk) {
      chunks_[static_cast<size_t>(chunk.queue)].push_back(chunk);
      match_chunks(chunk.queue);
    };
    sim_.add(regs_.get());
    sim_.add(llr_.get());
    sim_.add(out_.get());
  }
  regs_->set_backpressure(options_.backpressure);
}

void Env::clear_state() {
  total_pages_ = look_aside() ? kLookAsidePages : kInlinePages;
  harq_.reset(new gdr::HarqStore(total_pages_));
  models_.clear();
  for (int q = 0; q < kQueues; q++) {
    models_.emplace_back(new gdr::QueueModel(q, *harq_));
    refresh_model_config(q);
    const size_t index = static_cast<size_t>(q);
    for (int id : pending_[index]) {
      jobs_[static_cast<size_t>(id)]->done = true;
    }
    pending_[index].clear();
    expect_chunks_[index].clear();
    chunks_[index].clear();
    QueueState& st = state_[index];
    st = QueueState();
    st.desc_size = look_aside() ? (1 << std::min(setup_[index].desc_log2, 16)) : kInlineRing;
    st.cpl_size = look_aside() ? (1 << std::min(setup_[index].cpl_log2, 16)) : kInlineRing;
    st.desc_base = kDescRegion + kDescStride * static_cast<uint64_t>(q);
    st.cpl_base = kCplRegion + kCplStride * static_cast<uint64_t>(q);
  }
  llr_buffers_.clear();
  out_buffers_.clear();
  host_memory_.clear();
  card_memory_.clear();
  if (look_aside()) {
    host_->clear_regions();
    Region desc{"descriptor rings", kDescRegion, kDescRegion + kDescStride * kQueues, true, false};
    Region cpl{"completion rings", kCplRegion, kCplRegion + kCplStride * kQueues, false, true};
    Region llrs{"LLR buffers", kLlrRegion, kLlrRegionEnd, true, false};
    Region out{"output buffers", kOutRegion, kOutRegionEnd, false, true};
    host_->add_region(desc);
    host_->add_region(cpl);
    host_->add_region(llrs);
    host_->add_region(out);
    card_->clear_regions();
    Region harq{"HARQ region", kHarqBase,
                kHarqBase + kHarqPageBytes * static_cast<uint64_t>(total_pages_), true, true};
    card_->add_region(harq);
    llr_cursor_ = kLlrRegion;
    out_cursor_ = kOutRegion;
  } else {
    llr_->clear();
  }
}

void Env::refresh_model_config(int queue) {
  const QueueSetup& setup = setup_[static_cast<size_t>(queue)];
  gdr::QueueModelConfig& config = models_[static_cast<size_t>(queue)]->config();
  config.queue.lanes = lanes_;
  config.queue.look_aside = look_aside();
  config.queue.iter_cap = setup.iter_cap;
  config.queue.pool_share_pages = setup.pool_share;
  harq_->set_quota(queue, setup.harq_quota);
}

uint32_t Env::read_reg(uint32_t addr) {
  const RegAccess access = regs_->read(addr);
  if (access.error) {
    sim_.fail("register read of " + hex(addr) + " answered with an error");
  }
  return access.data;
}

void Env::write_reg(uint32_t addr, uint32_t value) {
  const RegAccess access = regs_->write(addr, value);
  if (access.error) {
    sim_.fail("register write to " + hex(addr) + " answered with an error");
  }
}

void Env::start(int reset_cycles) {
  reset_in_traffic(reset_cycles);
  identify();
}

void Env::identify() {
  const uint32_t id = read_reg(GDR_REG_ID);
  if (id != GDR_ID_VALUE) {
    sim_.fail("ID reads " + hex(id) + ", expected " + hex(GDR_ID_VALUE));
  }
  const uint32_t caps = read_reg(GDR_REG_CAPS);
  if (static_cast<int>(GDR_CAPS_LANES(caps)) != lanes_) {
    sim_.fail("CAPS gives " + std::to_string(GDR_CAPS_LANES(caps)) + " lanes, the build has " +
              std::to_string(lanes_));
  }
  if ((GDR_CAPS_INLINE(caps) != 0) != !look_aside()) {
    sim_.fail("CAPS inline bit does not match the build");
  }
  if (GDR_CAPS_QUEUES(caps) != kQueues) {
    sim_.fail("CAPS gives " + std::to_string(GDR_CAPS_QUEUES(caps)) + " queues");
  }
  program_globals();
}

void Env::program_globals() {
  if (look_aside()) {
    write_reg(GDR_REG_HARQ_BASE_LO, static_cast<uint32_t>(kHarqBase));
    write_reg(GDR_REG_HARQ_BASE_HI, static_cast<uint32_t>(kHarqBase >> 32));
    write_reg(GDR_REG_HARQ_PAGES, static_cast<uint32_t>(total_pages_));
  }
}

void Env::reset_in_traffic(int reset_cycles) {
  sim_.reset(reset_cycles);
  clear_state();
  stats_valid_ = true;
  for (QueueTotals& totals : totals_) {
    totals = QueueTotals();
  }
}

void Env::setup_queue(int queue, const QueueSetup& setup) {
  const size_t index = static_cast<size_t>(queue);
  setup_[index] = setup;
  const uint32_t q = static_cast<uint32_t>(queue);
  write_reg(GDR_REG_Q_WEIGHT(q), static_cast<uint32_t>(setup.weight));
  write_reg(GDR_REG_Q_HARQ_QUOTA(q), static_cast<uint32_t>(setup.harq_quota));
  write_reg(GDR_REG_Q_POOL_SHARE(q), static_cast<uint32_t>(setup.pool_share));
  write_reg(GDR_REG_Q_SLOT_LIMIT(q), static_cast<uint32_t>(setup.slot_limit));
  write_reg(GDR_REG_Q_ITER_CAP(q), static_cast<uint32_t>(setup.iter_cap));
  write_reg(GDR_REG_Q_IRQ_CFG(q), GDR_Q_IRQ_CFG(static_cast<uint32_t>(setup.irq_count),
                                                static_cast<uint32_t>(setup.irq_timer)));
  QueueState& st = state_[index];
  if (look_aside()) {
    st.desc_size = 1 << std::min(setup.desc_log2, 16);
    st.cpl_size = 1 << std::min(setup.cpl_log2, 16);
    write_reg(GDR_REG_Q_RING_CFG(q), GDR_Q_RING_CFG(static_cast<uint32_t>(setup.desc_log2),
                                                    static_cast<uint32_t>(setup.cpl_log2)));
    write_reg(GDR_REG_Q_DESC_BASE_LO(q), static_cast<uint32_t>(st.desc_base));
    write_reg(GDR_REG_Q_DESC_BASE_HI(q), static_cast<uint32_t>(st.desc_base >> 32));
    write_reg(GDR_REG_Q_CPL_BASE_LO(q), static_cast<uint32_t>(st.cpl_base));
    write_reg(GDR_REG_Q_CPL_BASE_HI(q), static_cast<uint32_t>(st.cpl_base >> 32));
  }
  write_reg(GDR_REG_Q_CTRL(q), setup.enable ? GDR_Q_CTRL_ENABLE : 0u);
  refresh_model_config(queue);
}

void Env::set_weight(int queue, int weight) {
  setup_[static_cast<size_t>(queue)].weight = weight;
  write_reg(GDR_REG_Q_WEIGHT(static_cast<uint32_t>(queue)), static_cast<uint32_t>(weight));
}

void Env::set_enable(int queue, bool enable) {
  setup_[static_cast<size_t>(queue)].enable = enable;
  write_reg(GDR_REG_Q_CTRL(static_cast<uint32_t>(queue)), enable ? GDR_Q_CTRL_ENABLE : 0u);
}

uint64_t Env::alloc(uint64_t& cursor, uint64_t lo, uint64_t hi, uint64_t size) {
  const uint64_t bytes = round_up(size, 4096);
  if (cursor + bytes > hi) {
    cursor = lo;
  }
  const uint64_t base = cursor;
  cursor += bytes;
  return base;
}

void Env::place_llrs(Job& job) {
  const uint64_t size = std::max<uint64_t>(job.llrs.size(), 1);
  const uint64_t base = alloc(llr_cursor_, kLlrRegion, kLlrRegionEnd, size + 64);
  host_memory_.write(base + job.llr_offset, reinterpret_cast<const uint8_t*>(job.llrs.data()),
                     job.llrs.size());
  llr_buffers_[base] = job.id;
  job.llr_addr = base;
  job.desc.llr_addr = base + job.llr_offset;
}

int Env::submit(const Job& posted, bool ring_doorbell) {
  const int queue = posted.queue;
  const size_t index = static_cast<size_t>(queue);
  QueueState& st = state_[index];

  // ring space: a slot is written again only after its completion arrived
  sim_.wait_until(
      [&] {
        const uint16_t oldest = pending_[index].empty()
                                    ? st.desc_pi
                                    : static_cast<uint16_t>(
                                          jobs_[static_cast<size_t>(pending_[index].front())]->ring_index);
        if (static_cast<uint16_t>(st.desc_pi - oldest) < st.desc_size) {
          return true;
        }
        service();
        return false;
      },
      2000000, "ring space on queue " + std::to_string(queue));

  jobs_.emplace_back(new Job(posted));
  Job& job = *jobs_.back();
  job.id = static_cast<int>(jobs_.size()) - 1;
  job.ring_index = st.desc_pi;
  if (job.desc.tag == 0) {
    job.desc.tag = kTagBase + static_cast<uint32_t>(job.id);
  }
  if (!look_aside()) {
    job.desc.generation = job.generation >= 0 ? job.generation : (job.ring_index / kInlineRing) & 0xff;
    job.desc.llr_addr = 0;
    job.desc.out_addr = 0;
  } else {
    place_llrs(job);
    if (job.desc.cb_index == 0 || !st.tb_open) {
      const uint64_t bytes = round_up(static_cast<uint64_t>(std::max(job.desc.tbs, 8)) / 8, 32);
      st.out_addr = alloc(out_cursor_, kOutRegion, kOutRegionEnd, bytes + 64);
      OutBuffer buffer;
      buffer.size = bytes;
      buffer.queue = queue;
      out_buffers_[st.out_addr] = buffer;
      st.tb_open = true;
    }
    out_buffers_[st.out_addr].jobs.push_back(job.id);
    job.desc.out_addr = st.out_addr + job.out_offset;
    if (job.desc.cb_index + 1 >= job.desc.cb_count) {
      st.tb_open = false;
    }
  }

  const std::array<uint8_t, gdr::kDescBytes> raw = gdr::pack_descriptor(job.desc);
  const int slot = job.ring_index % st.desc_size;
  if (look_aside()) {
    host_memory_.write(st.desc_base + 64u * static_cast<uint64_t>(slot), raw.data(), raw.size());
  } else {
    for (int word = 0; word < 8; word++) {
      const uint32_t value = static_cast<uint32_t>(raw[4 * word]) |
                             (static_cast<uint32_t>(raw[4 * word + 1]) << 8) |
                             (static_cast<uint32_t>(raw[4 * word + 2]) << 16) |
                             (static_cast<uint32_t>(raw[4 * word + 3]) << 24);
      write_reg(GDR_DESC_WINDOW(static_cast<uint32_t>(queue), static_cast<uint32_t>(slot),
                                static_cast<uint32_t>(word)),
                value);
    }
  }
  job.posted = sim_.cycle();
  pending_[index].push_back(job.id);
  st.desc_pi++;
  st.awaiting_doorbell.push_back(job.id);
  sim_.note("posted " + job_name(job));
  if (ring_doorbell) {
    doorbell(queue);
  }
  return job.id;
}

void Env::doorbell(int queue) {
  QueueState& st = state_[static_cast<size_t>(queue)];
  const RegAccess access =
      regs_->write(GDR_REG_Q_DESC_PI(static_cast<uint32_t>(queue)), st.desc_pi);
  if (access.error) {
    sim_.fail("doorbell of queue " + std::to_string(queue) + " answered with an error");
  }
  for (int id : st.awaiting_doorbell) {
    Job& job = *jobs_[static_cast<size_t>(id)];
    job.doorbell = access.done;
    if (!look_aside() && job.stream) {
      StreamJob stream;
      stream.job = id;
      stream.tuser = llr_tuser(queue, job.ring_index % kInlineRing, job.desc.generation);
      stream.llrs = job.llrs;
      stream.last = job.stream_last;
      const int delay = job.stream_delay >= 0 ? job.stream_delay : rng_.uniform(0, stream_delay_max);
      // a slot is posted from the second cycle after the doorbell
      stream.start_at = access.done + 2 + static_cast<uint64_t>(delay);
      llr_->add(stream);
    }
  }
  st.awaiting_doorbell.clear();
}

void Env::pause_completions(int queue, bool paused) {
  QueueState& st = state_[static_cast<size_t>(queue)];
  st.paused = paused;
  if (!paused) {
    poll(queue);
  }
}

void Env::step(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) {
    sim_.step();
    service();
  }
}

void Env::service() {
  if (in_service_) {
    return;
  }
  in_service_ = true;
  const uint32_t irq = sim_.dut().irq;
  for (int q = 0; q < kQueues; q++) {
    QueueState& st = state_[static_cast<size_t>(q)];
    if (((irq >> q) & 1u) && !pending_[static_cast<size_t>(q)].empty() &&
        sim_.cycle() >= st.last_poll + 16) {
      poll(q);
    }
  }
  if (sim_.cycle() >= last_sweep_ + 2048) {
    last_sweep_ = sim_.cycle();
    for (int q = 0; q < kQueues; q++) {
      if (!pending_[static_cast<size_t>(q)].empty()) {
        poll(q);
      }
    }
  }
  in_service_ = false;
}

void Env::poll(int queue) {
  const size_t index = static_cast<size_t>(queue);
  QueueState& st = state_[index];
  const uint32_t q = static_cast<uint32_t>(queue);
  st.last_poll = sim_.cycle();
  const uint16_t pi = static_cast<uint16_t>(read_reg(GDR_REG_Q_CPL_PI(q)) & 0xffffu);
  if (static_cast<uint16_t>(pi - st.cpl_ci) > st.cpl_size) {
    sim_.fail("queue " + std::to_string(queue) + " completion producer index " +
              std::to_string(pi) + " is more than a ring ahead of the consumer index " +
              std::to_string(st.cpl_ci));
  }
  while (st.cpl_seen != pi) {
    const int position = st.cpl_seen % st.cpl_size;
    uint8_t raw[gdr::kCplBytes];
    if (look_aside()) {
      const uint64_t addr = st.cpl_base + 16u * static_cast<uint64_t>(position);
      host_memory_.read(addr, raw, sizeof(raw));
      uint8_t poison[gdr::kCplBytes];
      std::fill(poison, poison + sizeof(poison), kPoison);
      host_memory_.write(addr, poison, sizeof(poison));
    } else {
      for (int word = 0; word < 4; word++) {
        const uint32_t value = read_reg(GDR_CPL_WINDOW(q, static_cast<uint32_t>(position),
                                                       static_cast<uint32_t>(word)));
        for (int byte = 0; byte < 4; byte++) {
          raw[4 * word + byte] = static_cast<uint8_t>(value >> (8 * byte));
        }
      }
    }
    const bool lost = st.lost_positions.erase(st.cpl_seen) != 0;
    if (lost) {
      // the entry was answered with an error, so its bytes were never written
      const int id = pending_[index].empty() ? -1 : pending_[index].front();
      if (id < 0) {
        sim_.fail("completion write error on queue " + std::to_string(queue) +
                  " without a job in flight");
      } else {
        Job& job = *jobs_[static_cast<size_t>(id)];
        pending_[index].pop_front();
        job.done = true;
        job.completed = sim_.cycle();
        gdr::JobHints hints;
        hints.desc_bus_error = job.desc_bus_error;
        hints.llr_error = job.status_in;
        models_[index]->push(job.desc, job.llrs, job.ring_index, hints);
        totals_[index].lost++;
        totals_[index].completed++;
        if (look_aside()) {
          host_memory_.erase(job.llr_addr, job.llrs.size() + 64);
          llr_buffers_.erase(job.llr_addr);
        }
      }
    } else {
      handle_completion(queue, raw);
    }
    st.cpl_seen++;
  }

  const QueueSetup& setup = setup_[index];
  const uint16_t unconsumed = static_cast<uint16_t>(pi - st.cpl_ci);
  if (setup.irq_count > 0 && unconsumed >= setup.irq_count) {
    bool raised = false;
    for (int wait = 0; wait < 4 && !raised; wait++) {
      raised = ((sim_.dut().irq >> queue) & 1u) != 0;
      if (!raised) {
        sim_.step();
      }
    }
    if (!raised) {
      sim_.fail("irq_o[" + std::to_string(queue) + "] low with " + std::to_string(unconsumed) +
                " unconsumed completions and a count of " + std::to_string(setup.irq_count));
    }
  }
  if (!st.paused && st.cpl_ci != st.cpl_seen) {
    write_reg(GDR_REG_Q_CPL_CI(q), st.cpl_seen);
    st.cpl_ci = st.cpl_seen;
  }
}

void Env::handle_completion(int queue, const uint8_t* raw) {
  const size_t index = static_cast<size_t>(queue);
  completions_++;
  const gdr::Completion cpl = gdr::unpack_completion(raw);
  bool poisoned = true;
  for (int i = 0; i < gdr::kCplBytes; i++) {
    poisoned = poisoned && raw[i] == kPoison;
  }
  if (poisoned) {
    sim_.fail("queue " + std::to_string(queue) +
              " completion entry read after the producer index moved but never written");
    return;
  }
  if (pending_[index].empty()) {
    sim_.fail("completion on queue " + std::to_string(queue) + " (tag " + hex(cpl.tag) +
              ", ring index " + std::to_string(cpl.ring_index) + ") without a job in flight");
    return;
  }
  const int id = pending_[index].front();
  pending_[index].pop_front();
  Job& job = *jobs_[static_cast<size_t>(id)];
  job.done = true;
  job.completed = sim_.cycle();
  job.cpl = cpl;
  sim_.note("completion of " + job_name(job) + " status " + std::to_string(cpl.status) +
            " iterations " + std::to_string(cpl.iterations) + " stored " +
            std::to_string(cpl.harq_stored) + " cycles " + std::to_string(cpl.cycles));

  if (look_aside()) {
    host_memory_.erase(job.llr_addr, job.llrs.size() + 64);
    llr_buffers_.erase(job.llr_addr);
  }

  QueueTotals& totals = totals_[index];
  totals.completed++;
  totals.errors += cpl.status != gdr::kStOk;
  totals.harq_not_stored += cpl.status == gdr::kStOk && !cpl.harq_stored;
  totals.cycles += cpl.cycles;
  totals.ok += cpl.status == gdr::kStOk;

  gdr::QueueStep step;
  if (job.may_flush && cpl.status == gdr::kStFlushed) {
    step = models_[index]->flushed(job.desc, job.ring_index);
    totals.flushed++;
  } else {
    gdr::JobHints hints;
    hints.desc_bus_error = job.desc_bus_error;
    hints.llr_error = job.status_in;
    gdr::HarqProcess& process = harq_->process(queue, job.desc.harq_proc);
    const bool new_data = process.stored() > 0 && process.ndi != job.desc.ndi;
    const bool appends = job.desc.harq_en &&
                         job.desc.cb_index == (new_data ? 0 : process.stored());
    const int used = harq_->pages_used(queue) - (new_data ? process.pages() : 0);
    const int pages = gdr::geometry_of(job.desc).pages();
    const bool could = used + pages <= harq_->quota(queue) &&
                       pages <= harq_->free_pages() + (new_data ? process.pages() : 0);
    if (cpl.status == gdr::kStOk) {
      hints.harq_stored = cpl.harq_stored ? 1 : 0;
    }
    step = models_[index]->push(job.desc, job.llrs, job.ring_index, hints);
    if (step.job.status == gdr::kStOk && appends) {
      if (cpl.harq_stored && harq_->pages_used(queue) > harq_->quota(queue)) {
        sim_.fail(job_name(job) + " stored soft bits beyond the queue's HARQ quota of " +
                  std::to_string(harq_->quota(queue)) + " pages");
      }
      if (!cpl.harq_stored && could) {
        totals.hint_overrides++;
        if (strict_harq) {
          sim_.fail(job_name(job) + " was refused HARQ pages that were free");
        }
      }
    }
    if (step.cpl.status == gdr::kStOk) {
      if (job.harq_bus_error) {
        step.cpl.status = gdr::kStErrHarqBus;
        harq_->drop_process(queue, job.desc.harq_proc);
      } else if (job.out_bus_error) {
        step.cpl.status = gdr::kStErrOutBus;
      } else if (job.status_after_ok != gdr::kStOk) {
        step.cpl.status = job.status_after_ok;
      }
    }
  }
  check_completion(job, step);

  // transport block output
  QueueState& st = state_[index];
  if (job.desc.cb_index == 0) {
    st.tb_ok = true;
    st.tb_abandoned = false;
  }
  const bool ok = step.cpl.status == gdr::kStOk;
  // a block without output abandons the rest of its transport block
  const bool writes = (ok || step.cpl.status == gdr::kStErrOutBus) && !st.tb_abandoned;
  st.tb_abandoned = !writes;
  st.tb_ok = st.tb_ok && ok;
  const bool check_bytes = step.tb_done && st.tb_ok;
  // an all-zero decision passes a CRC with zero initial value, so a pass
  // with other bytes than the transmitted ones is counted, not failed
  if (check_bytes && job.tb != nullptr && step.cpl.tb_crc_ok &&
      step.tb_bytes != gdr::pack_bits(job.tb->payload, job.tb->payload.size())) {
    totals.false_passes++;
  }
  if (look_aside()) {
    if (step.tb_done || job.desc.cb_index + 1 >= job.desc.cb_count) {
      const uint64_t base = job.desc.out_addr - job.out_offset;
      if (check_bytes) {
        const std::vector<uint8_t> seen = host_memory_.read(base, step.tb_bytes.size());
        if (seen != step.tb_bytes) {
          size_t first = 0;
          while (first < seen.size() && seen[first] == step.tb_bytes[first]) {
            first++;
          }
          sim_.fail("transport block bytes of " + job_name(job) + " differ from the model from byte " +
                    std::to_string(first) + " of " + std::to_string(seen.size()));
        }
        totals.tbs_checked++;
      }
      const auto found = out_buffers_.find(base);
      if (found != out_buffers_.end()) {
        host_memory_.erase(base, found->second.size + 64);
        out_buffers_.erase(found);
      }
    }
  } else {
    ExpectChunk expect;
    expect.job = id;
    expect.optional = !writes;
    expect.check_bytes = check_bytes;
    if (check_bytes) {
      expect.tb_bytes = step.tb_bytes;
    }
    expect_chunks_[index].push_back(expect);
    match_chunks(queue);
  }
}

void Env::check_completion(Job& job, const gdr::QueueStep& step) {
  const gdr::Completion& seen = job.cpl;
  const gdr::Completion& want = step.cpl;
  std::ostringstream diff;
  auto compare = [&diff](const char* field, long long got, long long expected) {
    if (got != expected) {
      diff << " " << field << " " << got << " (expected " << expected << ")";
    }
  };
  compare("queue", seen.queue, job.queue);
  compare("ring index", seen.ring_index, job.ring_index & 0xffff);
  compare("status", seen.status, want.status);
  if (!job.desc_bus_error) {
    compare("tag", seen.tag, job.desc.tag);
  }
  if (want.status == gdr::kStOk && seen.status == gdr::kStOk) {
    compare("iterations", seen.iterations, want.iterations);
    compare("converged", seen.converged, want.converged);
    compare("harq stored", seen.harq_stored, want.harq_stored);
    compare("cb crc", seen.cb_crc_ok, want.cb_crc_ok);
    compare("tb last", seen.tb_last, want.tb_last);
    if (want.tb_last) {
      compare("tb crc", seen.tb_crc_ok, want.tb_crc_ok);
    }
    if (seen.cycles == 0) {
      diff << " engine cycles zero";
    }
  } else if (want.status != gdr::kStErrHarqBus && want.status != gdr::kStErrOutBus &&
             want.status != gdr::kStFlushed) {
    // a job that was never dispatched reports zero engine fields
    compare("harq stored", seen.harq_stored, 0);
    compare("iterations", seen.iterations, 0);
    compare("converged", seen.converged, 0);
    compare("engine cycles", seen.cycles, 0);
    compare("cb crc", seen.cb_crc_ok, 0);
  } else if (want.status != gdr::kStErrOutBus) {
    compare("cb crc", seen.cb_crc_ok, 0);
  }
  if (!diff.str().empty()) {
    sim_.fail("completion of " + job_name(job) + ":" + diff.str());
  }
}

void Env::match_chunks(int queue) {
  const size_t index = static_cast<size_t>(queue);
  std::deque<ExpectChunk>& expect = expect_chunks_[index];
  std::deque<OutChunk>& chunks = chunks_[index];
  QueueState& st = state_[index];
  while (!chunks.empty() && !expect.empty()) {
    const OutChunk& chunk = chunks.front();
    const ExpectChunk& next = expect.front();
    const Job& job = *jobs_[static_cast<size_t>(next.job)];
    if (chunk.tag != job.desc.tag) {
      if (next.optional) {
        expect.pop_front();
        continue;
      }
      sim_.fail("output stream of queue " + std::to_string(queue) + " carries tag " +
                hex(chunk.tag) + " where " + job_name(job) + " was due");
      return;
    }
    std::ostringstream diff;
    if (chunk.status != job.cpl.status) {
      diff << " status " << chunk.status << " (completion " << job.cpl.status << ")";
    }
    if (chunk.cb_crc_ok != job.cpl.cb_crc_ok) {
      diff << " cb crc " << chunk.cb_crc_ok << " (completion " << job.cpl.cb_crc_ok << ")";
    }
    if (chunk.tb_last != job.cpl.tb_last) {
      diff << " tlast " << chunk.tb_last << " (completion " << job.cpl.tb_last << ")";
    }
    if (chunk.tb_last && chunk.tb_crc_ok != job.cpl.tb_crc_ok) {
      diff << " tb crc " << chunk.tb_crc_ok << " (completion " << job.cpl.tb_crc_ok << ")";
    }
    if (job.desc.cb_index == 0) {
      st.out_bytes.clear();
    }
    st.out_bytes.insert(st.out_bytes.end(), chunk.bytes.begin(), chunk.bytes.end());
    if (next.check_bytes) {
      if (st.out_bytes != next.tb_bytes) {
        size_t first = 0;
        while (first < st.out_bytes.size() && first < next.tb_bytes.size() &&
               st.out_bytes[first] == next.tb_bytes[first]) {
          first++;
        }
        diff << " transport block bytes differ from byte " << first << " (" << st.out_bytes.size()
             << " received, " << next.tb_bytes.size() << " expected)";
      }
      totals_[index].tbs_checked++;
    }
    if (!diff.str().empty()) {
      sim_.fail("output chunk of " + job_name(job) + ":" + diff.str());
    }
    chunks.pop_front();
    expect.pop_front();
  }
}

void Env::on_host_read(uint64_t addr, int beats, uint32_t resp) {
  if (resp == kRespOkay) {
    return;
  }
  if (addr >= kDescRegion && addr < kDescRegion + kDescStride * kQueues) {
    const int queue = static_cast<int>((addr - kDescRegion) / kDescStride);
    const QueueState& st = state_[static_cast<size_t>(queue)];
    const int first = static_cast<int>((addr - st.desc_base) / 64);
    const int last = static_cast<int>((addr + static_cast<uint64_t>(beats) * kBeatBytes - 1 - st.desc_base) / 64);
    for (int id : pending_[static_cast<size_t>(queue)]) {
      Job& job = *jobs_[static_cast<size_t>(id)];
      const int slot = job.ring_index % st.desc_size;
      if (slot >= first && slot <= last) {
        job.desc_bus_error = true;
      }
    }
    return;
  }
  auto found = llr_buffers_.upper_bound(addr);
  if (found == llr_buffers_.begin()) {
    sim_.fail("read error injected at " + hex(addr) + " outside every buffer");
    return;
  }
  --found;
  Job& job = *jobs_[static_cast<size_t>(found->second)];
  if (job.status_in == gdr::kStOk) {
    job.status_in = gdr::kStErrLlrBus;
  }
}

void Env::on_host_write(const AxiWriteEvent& event) {
  if (event.addr >= kOutRegion && event.addr < kOutRegionEnd) {
    auto found = out_buffers_.upper_bound(event.addr);
    bool inside = found != out_buffers_.begin();
    if (inside) {
      --found;
      inside = event.addr < found->first + found->second.size;
    }
    if (!inside) {
      sim_.fail("output write at " + hex(event.addr) + " outside every transport block's buffer");
      return;
    }
    if (event.error) {
      for (int id : found->second.jobs) {
        if (!jobs_[static_cast<size_t>(id)]->done) {
          jobs_[static_cast<size_t>(id)]->out_bus_error = true;
        }
      }
    }
    return;
  }
  if (event.addr >= kCplRegion && event.addr < kCplRegion + kCplStride * kQueues) {
    const int queue = static_cast<int>((event.addr - kCplRegion) / kCplStride);
    QueueState& st = state_[static_cast<size_t>(queue)];
    if (event.strb != 0xffffu && event.strb != 0xffff0000u) {
      sim_.fail("completion write with strobes " + hex(event.strb) + ", expected one 16-byte half");
      return;
    }

    // one ID for every completion write, so responses come in request order
    const int due = st.cpl_writes % st.cpl_size;
    const uint64_t due_addr = st.cpl_base + 32u * static_cast<uint64_t>(due / 2);
    const uint32_t due_strb = due % 2 != 0 ? 0xffff0000u : 0xffffu;
    if (event.addr != due_addr || event.strb != due_strb) {
      sim_.fail("queue " + std::to_string(queue) + " completion " + std::to_string(st.cpl_writes) +
                " written at " + hex(event.addr) + " with strobes " + hex(event.strb) +
                ", expected ring position " + std::to_string(due) + " of " +
                std::to_string(st.cpl_size) + " at " + hex(due_addr) + " with strobes " +
                hex(due_strb));
    }
    st.cpl_writes++;
    if (event.error) {
      const int position = static_cast<int>((event.addr - st.cpl_base) / 16) +
                           (event.strb == 0xffff0000u ? 1 : 0);
      uint16_t index = st.cpl_seen;
      while (index % st.cpl_size != position % st.cpl_size) {
        index++;
      }
      while (st.lost_positions.count(index) != 0) {
        index = static_cast<uint16_t>(index + st.cpl_size);
      }
      st.lost_positions.insert(index);
    }
  }
}

void Env::on_card_error(bool write) {
  std::vector<Job*> candidates;
  for (int q = 0; q < kQueues; q++) {
    for (int id : pending_[static_cast<size_t>(q)]) {
      Job& job = *jobs_[static_cast<size_t>(id)];
      if (job.desc.harq_en) {
        candidates.push_back(&job);
      }
    }
  }
  if (candidates.size() != 1) {
    sim_.fail(std::string("HARQ ") + (write ? "write" : "read") + " error injected with " +
              std::to_string(candidates.size()) + " HARQ jobs in flight, so it cannot be attributed");
    return;
  }
  candidates.front()->harq_bus_error = true;
}

bool Env::idle() const {
  for (int q = 0; q < kQueues; q++) {
    const size_t index = static_cast<size_t>(q);
    if (!pending_[index].empty() || !chunks_[index].empty()) {
      return false;
    }
    for (const ExpectChunk& expect : expect_chunks_[index]) {
      if (!expect.optional) {
        return false;
      }
    }
  }
  if (!look_aside() && (!llr_->idle() || out_->open())) {
    return false;
  }
  return true;
}

void Env::wait_idle(uint64_t timeout, const std::string& what) {
  const uint64_t limit = sim_.cycle() + timeout;
  while (!idle()) {
    if (sim_.cycle() >= limit) {
      for (int q = 0; q < kQueues; q++) {
        const size_t index = static_cast<size_t>(q);
        if (!pending_[index].empty()) {
          const Job& job = *jobs_[static_cast<size_t>(pending_[index].front())];
          std::fprintf(stderr, "  queue %d: %zu jobs without completion, oldest %s\n", q,
                       pending_[index].size(), job_name(job).c_str());
        }
        if (!chunks_[index].empty()) {
          std::fprintf(stderr, "  queue %d: %zu output chunks not matched to completions\n", q,
                       chunks_[index].size());
        }
      }
      sim_.fail("timed out after " + std::to_string(timeout) + " cycles waiting for " + what);
      return;
    }
    step();
  }
}

void Env::flush(int queue, uint64_t timeout) {
  const size_t index = static_cast<size_t>(queue);
  const uint32_t q = static_cast<uint32_t>(queue);
  for (int id : pending_[index]) {
    jobs_[static_cast<size_t>(id)]->may_flush = true;
  }
  const uint32_t enable = setup_[index].enable ? GDR_Q_CTRL_ENABLE : 0u;
  write_reg(GDR_REG_Q_CTRL(q), enable | GDR_Q_CTRL_FLUSH);
  const uint64_t limit = sim_.cycle() + timeout;
  while (true) {
    const uint32_t ctrl = read_reg(GDR_REG_Q_CTRL(q));
    if (ctrl & GDR_Q_CTRL_FLUSH_DONE) {
      if (ctrl & GDR_Q_CTRL_FLUSH) {
        sim_.fail("queue " + std::to_string(queue) + " reports flush done while still flushing");
      }
      break;
    }
    if (sim_.cycle() >= limit) {
      sim_.fail("queue " + std::to_string(queue) + " flush not done after " +
                std::to_string(timeout) + " cycles");
      return;
    }
    step(32);
  }
  const uint32_t status = read_reg(GDR_REG_STATUS);
  if (!GDR_STATUS_FLUSH_DONE(status, q) || GDR_STATUS_FLUSHING(status, q)) {
    sim_.fail("STATUS " + hex(status) + " disagrees with Q_CTRL after the flush of queue " +
              std::to_string(queue));
  }
  poll(queue);

  // descriptors never fetched are dropped without a completion
  QueueState& st = state_[index];
  for (int id : pending_[index]) {
    Job& job = *jobs_[static_cast<size_t>(id)];
    job.done = true;
    if (look_aside()) {
      host_memory_.erase(job.llr_addr, job.llrs.size() + 64);
      llr_buffers_.erase(job.llr_addr);
    }
  }
  pending_[index].clear();
  st.awaiting_doorbell.clear();
  if (!look_aside()) {
    llr_->cancel_queue(queue);
  }
  models_[index]->flush_done();
  st.tb_open = false;
  st.tb_ok = true;
}

void Env::check_end() {
  for (int q = 0; q < kQueues; q++) {
    const size_t index = static_cast<size_t>(q);
    for (const ExpectChunk& expect : expect_chunks_[index]) {
      if (!expect.optional) {
        sim_.fail("queue " + std::to_string(q) + " output chunk never arrived for " +
                  job_name(*jobs_[static_cast<size_t>(expect.job)]));
      }
    }
    if (!chunks_[index].empty()) {
      sim_.fail("queue " + std::to_string(q) + " has " + std::to_string(chunks_[index].size()) +
                " output chunks without a completion");
    }
  }
  if (check_stats && stats_valid_) {
    for (int q = 0; q < kQueues; q++) {
      const QueueTotals& totals = totals_[static_cast<size_t>(q)];
      const uint32_t queue = static_cast<uint32_t>(q);
      std::ostringstream diff;
      const uint32_t completed = read_reg(GDR_REG_S_COMPLETED(queue));
      const uint32_t errors = read_reg(GDR_REG_S_ERRORS(queue));
      if (completed != static_cast<uint32_t>(totals.completed)) {
        diff << " S_COMPLETED " << completed << " (expected " << totals.completed << ")";
      }
      if (errors != static_cast<uint32_t>(totals.errors + totals.lost)) {
        diff << " S_ERRORS " << errors << " (expected " << totals.errors + totals.lost << ")";
      }
      if (totals.lost == 0) {
        const uint32_t not_stored = read_reg(GDR_REG_S_HARQ_NOT_STORED(queue));
        const uint32_t cycles = read_reg(GDR_REG_S_CYCLES(queue));
        if (not_stored != static_cast<uint32_t>(totals.harq_not_stored)) {
          diff << " S_HARQ_NOT_STORED " << not_stored << " (expected " << totals.harq_not_stored << ")";
        }
        if (cycles != static_cast<uint32_t>(totals.cycles)) {
          diff << " S_CYCLES " << cycles << " (expected " << totals.cycles << ")";
        }
      }
      if (!diff.str().empty()) {
        sim_.fail("queue " + std::to_string(q) + " statistics:" + diff.str());
      }
    }
  }
  if (check_free_pages) {
    int used = 0;
    for (int q = 0; q < kQueues; q++) {
      used += harq_->pages_used(q);
    }
    const uint32_t free_pages = read_reg(GDR_REG_FREE_PAGES) & 0x3fffu;
    if (static_cast<int>(free_pages) != total_pages_ - used) {
      sim_.fail("FREE_PAGES reads " + std::to_string(free_pages) + ", the model holds " +
                std::to_string(used) + " of " + std::to_string(total_pages_) + " pages");
    }
  }
  if (look_aside() && (!host_->idle() || !card_->idle())) {
    sim_.fail("AXI transfers still outstanding at the end of the test");
  }
}

}  // namespace gdr_tb
