#include "Vgdr_top_la.h"
#include "Vgdr_top_la___024root.h"
#include "gdr_dut.h"
#include "gdr_probes.h"
#include "verilated.h"
#include "../coverage/gdr_coverage.h"

namespace gdr_tb {

namespace {

GDR_OPTIONAL_NET(read_ahead_pending, gdr_top_la__DOT__u_core__DOT__harq_prefetch_pending)
GDR_OPTIONAL_NET(read_ahead_pages, gdr_top_la__DOT__u_core__DOT__harq_prefetch_pages)
GDR_OPTIONAL_NET(read_ahead_hit, gdr_top_la__DOT__u_core__DOT__harq_prefetch_hit)

template <class Wide>
void copy_in(const Beat& beat, Wide& port) {
  for (int i = 0; i < kBeatWords; i++) {
    port[i] = beat[i];
  }
}

template <class Wide>
void copy_out(const Wide& port, Beat& beat) {
  for (int i = 0; i < kBeatWords; i++) {
    beat[i] = port[i];
  }
}

// slave side of one master
#define GDR_AXI_INPUTS(bus, port)          \
  top_->port##_awready_i = (bus).awready;  \
  top_->port##_wready_i = (bus).wready;    \
  top_->port##_bid_i = (bus).bid;          \
  top_->port##_bresp_i = (bus).bresp;      \
  top_->port##_bvalid_i = (bus).bvalid;    \
  top_->port##_arready_i = (bus).arready;  \
  top_->port##_rid_i = (bus).rid;          \
  top_->port##_rresp_i = (bus).rresp;      \
  top_->port##_rlast_i = (bus).rlast;      \
  top_->port##_rvalid_i = (bus).rvalid;    \
  copy_in((bus).rdata, top_->port##_rdata_i)

#define GDR_AXI_OUTPUTS(bus, port)               \
  (bus).awvalid = top_->port##_awvalid_o;        \
  (bus).awid = top_->port##_awid_o;              \
  (bus).awaddr = top_->port##_awaddr_o;          \
  (bus).awlen = top_->port##_awlen_o;            \
  (bus).awsize = top_->port##_awsize_o;          \
  (bus).awburst = top_->port##_awburst_o;        \
  (bus).awlock = top_->port##_awlock_o;          \
  (bus).awcache = top_->port##_awcache_o;        \
  (bus).awprot = top_->port##_awprot_o;          \
  (bus).awqos = top_->port##_awqos_o;            \
  (bus).wvalid = top_->port##_wvalid_o;          \
  copy_out(top_->port##_wdata_o, (bus).wdata);   \
  (bus).wstrb = top_->port##_wstrb_o;            \
  (bus).wlast = top_->port##_wlast_o;            \
  (bus).bready = top_->port##_bready_o;          \
  (bus).arvalid = top_->port##_arvalid_o;        \
  (bus).arid = top_->port##_arid_o;              \
  (bus).araddr = top_->port##_araddr_o;          \
  (bus).arlen = top_->port##_arlen_o;            \
  (bus).arsize = top_->port##_arsize_o;          \
  (bus).arburst = top_->port##_arburst_o;        \
  (bus).arlock = top_->port##_arlock_o;          \
  (bus).arcache = top_->port##_arcache_o;        \
  (bus).arprot = top_->port##_arprot_o;          \
  (bus).arqos = top_->port##_arqos_o;            \
  (bus).rready = top_->port##_rready_o

class DutLookAside : public Dut {
 public:
  explicit DutLookAside(VerilatedContext* context)
      : context_(context), top_(new Vgdr_top_la{context}) {
    // rst_ni starts high so that its fall is an event the model sees
    top_->clk_i = 0;
    top_->rst_ni = 1;
    write_inputs();
    top_->eval();
  }
  ~DutLookAside() override { delete top_; }

  Variant variant() const override { return Variant::kLookAside; }
  const char* name() const override { return "gdr_top_la"; }

  void write_inputs() override {
    top_->rst_ni = rst_n;
    top_->s_axil_awaddr_i = axil.awaddr;
    top_->s_axil_awprot_i = 0;
    top_->s_axil_awvalid_i = axil.awvalid;
    top_->s_axil_wdata_i = axil.wdata;
    top_->s_axil_wstrb_i = axil.wstrb;
    top_->s_axil_wvalid_i = axil.wvalid;
    top_->s_axil_bready_i = axil.bready;
    top_->s_axil_araddr_i = axil.araddr;
    top_->s_axil_arprot_i = 0;
    top_->s_axil_arvalid_i = axil.arvalid;
    top_->s_axil_rready_i = axil.rready;
    GDR_AXI_INPUTS(m0, m0_axi);
    GDR_AXI_INPUTS(m1, m1_axi);
  }

  void eval() override {
    context_->timeInc(1);
    top_->eval();
  }

  void read_outputs() override {
    axil.awready = top_->s_axil_awready_o;
    axil.wready = top_->s_axil_wready_o;
    axil.bresp = top_->s_axil_bresp_o;
    axil.bvalid = top_->s_axil_bvalid_o;
    axil.arready = top_->s_axil_arready_o;
    axil.rdata = top_->s_axil_rdata_o;
    axil.rresp = top_->s_axil_rresp_o;
    axil.rvalid = top_->s_axil_rvalid_o;
    GDR_AXI_OUTPUTS(m0, m0_axi);
    GDR_AXI_OUTPUTS(m1, m1_axi);
    irq = top_->irq_o;
#define CORE(net) top_->rootp->gdr_top_la__DOT__u_core__DOT__##net
    GDR_SAMPLE_PROBES(probes);
    GDR_SAMPLE_TRACE(probes);
#undef CORE
  }

  void clock() override {
    top_->clk_i = 1;
    context_->timeInc(1);
    top_->eval();
    top_->clk_i = 0;
    context_->timeInc(1);
    top_->eval();
  }

  void finish() override { top_->final(); gdr_write_coverage(top_->contextp()); }

 private:
  VerilatedContext* context_;
  Vgdr_top_la* top_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(VerilatedContext* context) {
  return std::unique_ptr<Dut>(new DutLookAside(context));
}

}  // namespace gdr_tb
