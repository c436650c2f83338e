VERILATOR ?= verilator
AXI_DMA_BUILD ?= build/unit/axi_dma
AXI_DMA_OPT ?= -O2
AXI_DMA_LATENCIES ?= 0 50 400
AXI_DMA_SEED ?= 1
AXI_DMA_RTL := rtl/gdr_pkg.sv rtl/gdr_fifo.sv rtl/gdr_ram_1r1w.sv rtl/gdr_llr_fetch.sv rtl/gdr_axi_rd.sv \
  rtl/gdr_axi_wr.sv dv/unit/axi_dma/gdr_axi_dma_tb.sv
AXI_DMA_TB := dv/unit/axi_dma/tb.cpp
AXI_DMA_VLT := dv/unit/axi_dma/waivers.vlt

UNIT_TESTS += unit-axi_dma

.PHONY: unit-axi_dma
unit-axi_dma: $(AXI_DMA_BUILD)/Vgdr_axi_dma_tb
	@for latency in $(AXI_DMA_LATENCIES); do \
	  $(AXI_DMA_BUILD)/Vgdr_axi_dma_tb +verilator+rand+reset+2 +latency=$$latency +seed=$(AXI_DMA_SEED) \
	    || exit 1; \
	done

$(AXI_DMA_BUILD)/Vgdr_axi_dma_tb: $(AXI_DMA_RTL) $(AXI_DMA_TB) $(AXI_DMA_VLT) rtl/gdr_assert.svh dv/model/gdr_ldpc.h
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 4 -Wall --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module gdr_axi_dma_tb -CFLAGS "$(AXI_DMA_OPT) -I$(abspath dv/model)" \
	  --Mdir $(@D) -o Vgdr_axi_dma_tb \
	  $(AXI_DMA_VLT) $(AXI_DMA_RTL) $(abspath $(AXI_DMA_TB))
