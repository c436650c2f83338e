#pragma once

#include <cstdint>
#include <memory>

#include "gdr_bus.h"

class VerilatedContext;

namespace gdr_tb {

enum class Variant { kLookAside, kInline };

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
};

// Defined by the wrapper of the top that the binary is built for
std::unique_ptr<Dut> make_dut(VerilatedContext* context);

}  // namespace gdr_tb
