VERILATOR ?= verilator
HARQ_BACKEND_BUILD ?= build/unit/harq_backend
HARQ_BACKEND_OPT ?= -O2
HARQ_BACKEND_SEED ?=
HARQ_BACKEND_TB := dv/unit/harq_backend/tb.cpp
HARQ_BACKEND_VLT := dv/unit/harq_backend/waivers.vlt
HARQ_SRAM_RTL := rtl/gdr_pkg.sv rtl/gdr_fifo.sv rtl/gdr_ram_1p.sv rtl/gdr_harq_sram.sv
HARQ_AXI_RTL := rtl/gdr_pkg.sv rtl/gdr_fifo.sv rtl/gdr_harq_axi.sv
HARQ_BACKEND_FLAGS := --cc --exe --build -j 4 -Wall --assert --x-assign unique --x-initial unique -Irtl

# sram builds by page count: the layout size and the full 2 MiB
HARQ_SRAM_BUILDS := 128 1024
HARQ_BACKEND_BINS := $(foreach b,$(HARQ_SRAM_BUILDS),$(HARQ_BACKEND_BUILD)/sram_$(b)/Vgdr_harq_sram) \
  $(HARQ_BACKEND_BUILD)/axi/Vgdr_harq_axi

UNIT_TESTS += unit-harq_backend

.PHONY: unit-harq_backend
unit-harq_backend: $(HARQ_BACKEND_BINS)
	@for bin in $(HARQ_BACKEND_BINS); do \
	  $$bin +verilator+rand+reset+2 $(if $(HARQ_BACKEND_SEED),+seed=$(HARQ_BACKEND_SEED)) || exit 1; done

$(HARQ_BACKEND_BUILD)/sram_%/Vgdr_harq_sram: $(HARQ_SRAM_RTL) $(HARQ_BACKEND_TB) $(HARQ_BACKEND_VLT) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(HARQ_BACKEND_FLAGS) --top-module gdr_harq_sram -GPAGE_COUNT=$* \
	  -CFLAGS "$(HARQ_BACKEND_OPT) -DTB_PAGES=$* -DTB_AXI=0" \
	  --Mdir $(@D) -o Vgdr_harq_sram \
	  $(HARQ_BACKEND_VLT) $(HARQ_SRAM_RTL) $(abspath $(HARQ_BACKEND_TB))

$(HARQ_BACKEND_BUILD)/axi/Vgdr_harq_axi: $(HARQ_AXI_RTL) $(HARQ_BACKEND_TB) $(HARQ_BACKEND_VLT) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(HARQ_BACKEND_FLAGS) --top-module gdr_harq_axi \
	  -CFLAGS "$(HARQ_BACKEND_OPT) -DTB_PAGES=256 -DTB_AXI=1" \
	  --Mdir $(@D) -o Vgdr_harq_axi \
	  $(HARQ_BACKEND_VLT) $(HARQ_AXI_RTL) $(abspath $(HARQ_BACKEND_TB))
