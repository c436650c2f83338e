VERILATOR ?= verilator
PYTHON ?= python3
RATE_RECOVERY_BUILD ?= build/unit/rate_recovery
RATE_RECOVERY_OPT ?= -O2
RATE_RECOVERY_SEED ?= 1
RATE_RECOVERY_JOBS ?= 60
RATE_RECOVERY_DIR := dv/unit/rate_recovery
RATE_RECOVERY_RTL := rtl/gdr_pkg.sv rtl/gdr_bg_pkg.sv rtl/gdr_rr_pkg.sv \
  rtl/gdr_ram_1r1w.sv rtl/gdr_fifo.sv rtl/gdr_rr_divider.sv rtl/gdr_rr_setup.sv \
  rtl/gdr_rr_deinterleave.sv rtl/gdr_rr_position.sv rtl/gdr_rr_stage.sv \
  rtl/gdr_rr_stage_bank.sv rtl/gdr_rr_stage_read.sv \
  rtl/gdr_rr_gearbox.sv rtl/gdr_rr_harq_buf.sv rtl/gdr_rr_combine.sv \
  rtl/gdr_rr_writeback.sv rtl/gdr_rate_recovery.sv
RATE_RECOVERY_TB := $(RATE_RECOVERY_DIR)/tb_rate_recovery.sv
RATE_RECOVERY_CPP := $(RATE_RECOVERY_DIR)/tb.cpp dv/model/gdr_ratematch.cpp dv/model/gdr_basegraph.cpp
RATE_RECOVERY_HDR := dv/model/gdr_ratematch.h dv/model/gdr_basegraph.h dv/model/gdr_ldpc.h
RATE_RECOVERY_VLT := $(RATE_RECOVERY_DIR)/waivers.vlt
RATE_RECOVERY_CASES := $(RATE_RECOVERY_BUILD)/py3gpp_cases.txt
# one build per lane count: the full build and the layout build
RATE_RECOVERY_LANE_BUILDS := 384 96
RATE_RECOVERY_BINS := $(foreach l,$(RATE_RECOVERY_LANE_BUILDS),$(RATE_RECOVERY_BUILD)/lanes$(l)/Vtb_rate_recovery)
RATE_RECOVERY_RUN := +verilator+rand+reset+2 +verilator+seed+$(RATE_RECOVERY_SEED) \
  --seed $(RATE_RECOVERY_SEED) --jobs $(RATE_RECOVERY_JOBS) --cases $(RATE_RECOVERY_CASES)

UNIT_TESTS += unit-rate_recovery

.PHONY: unit-rate_recovery

unit-rate_recovery: $(RATE_RECOVERY_BINS) $(RATE_RECOVERY_CASES)
	@for bin in $(RATE_RECOVERY_BINS); do $$bin $(RATE_RECOVERY_RUN) || exit 1; done
	$(RATE_RECOVERY_BUILD)/lanes384/Vtb_rate_recovery +verilator+rand+reset+2 --measure

$(RATE_RECOVERY_CASES): $(RATE_RECOVERY_DIR)/gen_cases.py
	@mkdir -p $(@D)
	$(PYTHON) $(RATE_RECOVERY_DIR)/gen_cases.py --out $@ --seed $(RATE_RECOVERY_SEED)

$(RATE_RECOVERY_BUILD)/lanes%/Vtb_rate_recovery: $(RATE_RECOVERY_RTL) $(RATE_RECOVERY_TB) $(RATE_RECOVERY_CPP) $(RATE_RECOVERY_HDR) $(RATE_RECOVERY_VLT) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 4 -Wall --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module tb_rate_recovery -GLANES=$* \
	  -CFLAGS "$(RATE_RECOVERY_OPT) -std=c++17 -DTB_LANES=$* -I$(abspath dv/model)" \
	  --Mdir $(@D) -o Vtb_rate_recovery \
	  $(RATE_RECOVERY_VLT) $(RATE_RECOVERY_RTL) $(RATE_RECOVERY_TB) $(abspath $(RATE_RECOVERY_CPP))
