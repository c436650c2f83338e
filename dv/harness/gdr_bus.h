#pragma once

#include <array>
#include <cstdint>

namespace gdr_tb {

constexpr int kBeatBytes = 32;
constexpr int kBeatWords = kBeatBytes / 4;

using Beat = std::array<uint32_t, kBeatWords>;

// Port values of one AXI4 master of the design, as seen between clock edges.
// Fields named after the master's outputs are written by the top wrapper,
// the others by the slave model.
struct AxiBus {
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0;
  uint32_t awsize = 0;
  uint32_t awburst = 0;
  uint32_t awlock = 0;
  uint32_t awcache = 0;
  uint32_t awprot = 0;
  uint32_t awqos = 0;
  bool awready = false;

  bool wvalid = false;
  Beat wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool wready = false;

  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
  bool bready = false;

  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0;
  uint32_t arsize = 0;
  uint32_t arburst = 0;
  uint32_t arlock = 0;
  uint32_t arcache = 0;
  uint32_t arprot = 0;
  uint32_t arqos = 0;
  bool arready = false;

  bool rvalid = false;
  uint32_t rid = 0;
  Beat rdata{};
  uint32_t rresp = 0;
  bool rlast = false;
  bool rready = false;
};

struct AxilBus {
  bool awvalid = false;
  uint32_t awaddr = 0;
  bool awready = false;
  bool wvalid = false;
  uint32_t wdata = 0;
  uint32_t wstrb = 0;
  bool wready = false;
  bool bvalid = false;
  uint32_t bresp = 0;
  bool bready = false;
  bool arvalid = false;
  uint32_t araddr = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint32_t rresp = 0;
  bool rready = false;
};

struct ApbBus {
  uint32_t paddr = 0;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
};

struct AxisLlrBus {
  Beat tdata{};
  uint32_t tkeep = 0;
  uint32_t tuser = 0;
  bool tlast = false;
  bool tvalid = false;
  bool tready = false;
};

struct AxisOutBus {
  Beat tdata{};
  uint32_t tkeep = 0;
  uint64_t tuser = 0;
  bool tlast = false;
  bool tvalid = false;
  bool tready = false;
};

constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespSlvErr = 2;
constexpr uint32_t kRespDecErr = 3;

}  // namespace gdr_tb
