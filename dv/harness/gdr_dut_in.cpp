#include "Vgdr_top_in.h"
#include "Vgdr_top_in___024root.h"
#include "gdr_dut.h"
#include "gdr_probes.h"
#include "verilated.h"
#include "../coverage/gdr_coverage.h"

namespace gdr_tb {

namespace {

GDR_OPTIONAL_NET(read_ahead_pending, gdr_top_in__DOT__u_core__DOT__harq_prefetch_pending)
GDR_OPTIONAL_NET(read_ahead_pages, gdr_top_in__DOT__u_core__DOT__harq_prefetch_pages)
GDR_OPTIONAL_NET(read_ahead_hit, gdr_top_in__DOT__u_core__DOT__harq_prefetch_hit)

class DutInline : public Dut {
 public:
  explicit DutInline(VerilatedContext* context)
      : context_(context), top_(new Vgdr_top_in{context}) {
    // rst_ni starts high so that its fall is an event the model sees
    top_->clk_i = 0;
    top_->rst_ni = 1;
    write_inputs();
    top_->eval();
  }
  ~DutInline() override { delete top_; }

  Variant variant() const override { return Variant::kInline; }
  const char* name() const override { return "gdr_top_in"; }

  void write_inputs() override {
    top_->rst_ni = rst_n;
    top_->apb_paddr_i = apb.paddr;
    top_->apb_psel_i = apb.psel;
    top_->apb_penable_i = apb.penable;
    top_->apb_pwrite_i = apb.pwrite;
    top_->apb_pwdata_i = apb.pwdata;
    top_->apb_pstrb_i = apb.pstrb;
    for (int i = 0; i < kBeatWords; i++) {
      top_->s_axis_llr_tdata_i[i] = llr.tdata[i];
    }
    top_->s_axis_llr_tkeep_i = llr.tkeep;
    top_->s_axis_llr_tuser_i = llr.tuser;
    top_->s_axis_llr_tlast_i = llr.tlast;
    top_->s_axis_llr_tvalid_i = llr.tvalid;
    top_->m_axis_out_tready_i = out.tready;
  }

  void eval() override {
    context_->timeInc(1);
    top_->eval();
  }

  void read_outputs() override {
    apb.pready = top_->apb_pready_o;
    apb.prdata = top_->apb_prdata_o;
    apb.pslverr = top_->apb_pslverr_o;
    llr.tready = top_->s_axis_llr_tready_o;
    for (int i = 0; i < kBeatWords; i++) {
      out.tdata[i] = top_->m_axis_out_tdata_o[i];
    }
    out.tkeep = top_->m_axis_out_tkeep_o;
    out.tuser = top_->m_axis_out_tuser_o;
    out.tlast = top_->m_axis_out_tlast_o;
    out.tvalid = top_->m_axis_out_tvalid_o;
    irq = top_->irq_o;
#define CORE(net) top_->rootp->gdr_top_in__DOT__u_core__DOT__##net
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
  Vgdr_top_in* top_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(VerilatedContext* context) {
  return std::unique_ptr<Dut>(new DutInline(context));
}

}  // namespace gdr_tb
