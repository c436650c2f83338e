#pragma once

#include <cstdint>
#include <memory>

#include "gdr_bus.h"

class VerilatedContext;

namespace gdr_tb {

enum class Variant { kLookAside, kInline };

// Named nets of gdr_core, sampled with the outputs. A job identity is
// queue * 32 + ring slot.
struct CoreProbes {
  bool desc = false;  // descriptor handed to the parser
  uint32_t desc_jid = 0;
  bool start[2] = {false, false};  // start handshake of each engine
  uint32_t start_jid[2] = {0, 0};
  bool done[2] = {false, false};
  uint32_t done_jid[2] = {0, 0};
  bool harq_rsp = false;  // reservation answered for the job on harq_req
  uint32_t harq_jid = 0;
  int harq_act = 0;       // 0 none, 1 combine, 2 append
  bool pf_hdr = false;    // prefetch header handshake
  uint32_t pf_hdr_jid = 0;
  uint32_t pf_written = 0;
  bool pf_data = false;   // prefetch data handshake
  uint32_t flush_active = 0;
  // prefetch ahead of dispatch, in a core that has it
  bool has_ahead = false;
  uint32_t ahead_pending = 0;
  uint32_t ahead_pages = 0;
  bool ahead_hit = false;  // a dispatched job starts to take its soft bits from the buffer
  // handshakes for the core trace (CoreTrace)
  uint32_t trace = 0;
  uint32_t trace_rd_jid = 0;
  uint32_t trace_loaded_jid = 0;
  uint32_t trace_wb_jid = 0;
};

// One top of the design behind plain port structures. The wrapper copies the
// structures to the model before evaluation and back afterwards.
class Dut {
 public:
  virtual ~Dut() = default;

  virtual Variant variant() const = 0;
  virtual const char* name() const = 0;

  virtual void write_inputs() = 0;
  virtual void eval() = 0;
  virtual void read_outputs() = 0;
  virtual void clock() = 0;
  virtual void finish() = 0;

  bool rst_n = true;
  uint32_t irq = 0;

  AxilBus axil;
  AxiBus m0;
  AxiBus m1;

  ApbBus apb;
  AxisLlrBus llr;
  AxisOutBus out;

  CoreProbes probes;
};

// Defined by the wrapper of the top that the binary is built for
std::unique_ptr<Dut> make_dut(VerilatedContext* context);

}  // namespace gdr_tb
