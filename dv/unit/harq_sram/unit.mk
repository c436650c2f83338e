VERILATOR ?= verilator
HARQ_SRAM_BUILD ?= build/unit/harq_sram
HARQ_SRAM_OPT ?= -O2
HARQ_SRAM_TB := dv/unit/harq_sram/tb.cpp
HARQ_SRAM_UNIT_RTL := rtl/gdr_pkg.sv rtl/gdr_fifo.sv rtl/gdr_ram_1p.sv rtl/gdr_harq_sram.sv

# the layout size and the full 2 MiB
HARQ_SRAM_SIZES := 128 1024
HARQ_SRAM_BINS := $(foreach b,$(HARQ_SRAM_SIZES),$(HARQ_SRAM_BUILD)/$(b)/Vgdr_harq_sram)

UNIT_TESTS += unit-harq_sram

.PHONY: unit-harq_sram
unit-harq_sram: $(HARQ_SRAM_BINS)
	@for bin in $(HARQ_SRAM_BINS); do $$bin +verilator+rand+reset+2 || exit 1; done

$(HARQ_SRAM_BUILD)/%/Vgdr_harq_sram: $(HARQ_SRAM_UNIT_RTL) $(HARQ_SRAM_TB) dv/unit/harq_backend/waivers.vlt \
    rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 4 -Wall --assert --x-assign unique --x-initial unique -Irtl \
	  --top-module gdr_harq_sram -GPAGE_COUNT=$* -CFLAGS "$(HARQ_SRAM_OPT) -DTB_PAGES=$*" \
	  --Mdir $(@D) -o Vgdr_harq_sram \
	  dv/unit/harq_backend/waivers.vlt $(HARQ_SRAM_UNIT_RTL) $(abspath $(HARQ_SRAM_TB))
