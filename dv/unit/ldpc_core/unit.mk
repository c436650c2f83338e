VERILATOR ?= verilator
PYTHON ?= python3
LDPC_CORE_BUILD ?= build/unit/ldpc_core
LDPC_CORE_OPT ?= -O2
LDPC_CORE_JOBS ?= 4
LDPC_CORE_SEED ?= 7
LDPC_CORE_DIR := dv/unit/ldpc_core
LDPC_CORE_CASES := dv/tests/cases/ldpc_core_cases.txt
LDPC_CORE_WORDS := $(LDPC_CORE_BUILD)/codewords.txt
LDPC_CORE_VLT := $(LDPC_CORE_DIR)/waivers.vlt
LDPC_CORE_RTL := rtl/gdr_pkg.sv rtl/gdr_bg_pkg.sv rtl/gdr_ldpc_pkg.sv rtl/gdr_fifo.sv \
  rtl/gdr_ram_1r1w.sv rtl/gdr_circ_shifter.sv rtl/gdr_bg_rom.sv rtl/gdr_ldpc_fetch.sv \
  rtl/gdr_ldpc_sched.sv rtl/gdr_ldpc_lane_array.sv rtl/gdr_ldpc_readout.sv rtl/gdr_ldpc_core.sv
LDPC_CORE_MODEL := dv/model/gdr_ldpc.cpp dv/model/gdr_basegraph.cpp dv/model/gdr_encoder.cpp
LDPC_CORE_TB := $(LDPC_CORE_DIR)/tb.cpp
LDPC_CORE_LANES := 384 96
LDPC_CORE_BINS := $(foreach lanes,$(LDPC_CORE_LANES),$(LDPC_CORE_BUILD)/$(lanes)/Vgdr_ldpc_core)
LDPC_CORE_PLUSARGS = +verilator+rand+reset+2 +verilator+seed+$(LDPC_CORE_SEED)

UNIT_TESTS += unit-ldpc_core
ENGINE_CYCLES_TARGETS += cycles-engine

.PHONY: unit-ldpc_core ldpc_core-cases cycles-engine

# the unit test includes the cycle check, because a write order that costs cycles decodes the same bits
unit-ldpc_core: ldpc_core-cases cycles-engine

ldpc_core-cases: $(LDPC_CORE_BINS) $(LDPC_CORE_WORDS)
	@for bin in $(LDPC_CORE_BINS); do \
	  $$bin --cases $(LDPC_CORE_CASES) --codewords $(LDPC_CORE_WORDS) \
	    --seed $(LDPC_CORE_SEED) $(LDPC_CORE_PLUSARGS) || exit 1; \
	done

# fails when any graph and active-layer count misses 1.15 x circulants per iteration
cycles-engine: $(LDPC_CORE_BUILD)/384/Vgdr_ldpc_core
	$(LDPC_CORE_BUILD)/384/Vgdr_ldpc_core --cycles --seed $(LDPC_CORE_SEED) $(LDPC_CORE_PLUSARGS)

$(LDPC_CORE_WORDS): $(LDPC_CORE_CASES) $(LDPC_CORE_DIR)/gen_codewords.py
	@mkdir -p $(@D)
	$(PYTHON) $(LDPC_CORE_DIR)/gen_codewords.py --cases $(LDPC_CORE_CASES) --out $@

# a fresh folder per build, because an incremental verilator build can keep stale objects
$(LDPC_CORE_BUILD)/%/Vgdr_ldpc_core: $(LDPC_CORE_RTL) $(LDPC_CORE_TB) $(LDPC_CORE_MODEL) $(LDPC_CORE_VLT) rtl/gdr_assert.svh
	rm -rf $(@D)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j $(LDPC_CORE_JOBS) -Wall --assert \
	  --x-assign unique --x-initial unique -Irtl --top-module gdr_ldpc_core -GLANES=$* \
	  -CFLAGS "$(LDPC_CORE_OPT) -std=c++17 -DTB_LANES=$* -I$(abspath dv/model)" \
	  -MAKEFLAGS "OPT_FAST=$(LDPC_CORE_OPT) OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
	  --Mdir $(@D) -o Vgdr_ldpc_core \
	  $(LDPC_CORE_VLT) $(LDPC_CORE_RTL) $(abspath $(LDPC_CORE_TB)) \
	  $(foreach src,$(LDPC_CORE_MODEL),$(abspath $(src)))
