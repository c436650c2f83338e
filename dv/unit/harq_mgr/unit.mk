VERILATOR ?= verilator
HARQ_MGR_BUILD ?= build/unit/harq_mgr
HARQ_MGR_OPT ?= -O2
HARQ_MGR_SEED ?=
HARQ_MGR_RTL := rtl/gdr_pkg.sv rtl/gdr_sched_pkg.sv rtl/gdr_fifo.sv rtl/gdr_ram_1r1w.sv rtl/gdr_harq_ahead.sv \
  rtl/gdr_harq_ahead_buf.sv rtl/gdr_harq_ahead_pick.sv rtl/gdr_harq_ahead_order.sv \
  rtl/gdr_harq_alloc.sv rtl/gdr_harq_inflight.sv rtl/gdr_harq_chain.sv rtl/gdr_harq_cols.sv \
  rtl/gdr_harq_proc.sv rtl/gdr_harq_prefetch.sv rtl/gdr_harq_wb.sv rtl/gdr_harq_mgr.sv
HARQ_MGR_TB := dv/unit/harq_mgr/tb.cpp
HARQ_MGR_VLT := dv/unit/harq_mgr/waivers.vlt

# builds by page count: a small pool that recycles pages constantly, and the IN and LA sizes
HARQ_MGR_BUILDS := 64 1024 8192
HARQ_MGR_BINS := $(foreach b,$(HARQ_MGR_BUILDS),$(HARQ_MGR_BUILD)/$(b)/Vgdr_harq_mgr)

UNIT_TESTS += unit-harq_mgr

.PHONY: unit-harq_mgr
unit-harq_mgr: $(HARQ_MGR_BINS)
	@for bin in $(HARQ_MGR_BINS); do \
	  $$bin +verilator+rand+reset+2 $(if $(HARQ_MGR_SEED),+seed=$(HARQ_MGR_SEED)) || exit 1; done

# quota writes under appends, at the smallest pool and the IN size
HARQ_MGR_QUOTA_BINS := $(HARQ_MGR_BUILD)/64/Vgdr_harq_mgr $(HARQ_MGR_BUILD)/1024/Vgdr_harq_mgr
UNIT_SHARED_BINS += $(HARQ_MGR_QUOTA_BINS)

UNIT_TESTS += unit-harq_mgr-quota_change

.PHONY: unit-harq_mgr-quota_change
unit-harq_mgr-quota_change: $(HARQ_MGR_QUOTA_BINS)
	@for bin in $(HARQ_MGR_QUOTA_BINS); do \
	  $$bin +verilator+rand+reset+2 +quota_change $(if $(HARQ_MGR_SEED),+seed=$(HARQ_MGR_SEED)) || exit 1; done

$(HARQ_MGR_BUILD)/%/Vgdr_harq_mgr: $(HARQ_MGR_RTL) $(HARQ_MGR_TB) $(HARQ_MGR_VLT) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 -Wall --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module gdr_harq_mgr -GPAGE_COUNT=$* \
	  -CFLAGS "$(HARQ_MGR_OPT) -DTB_PAGES=$*" \
	  --Mdir $(@D) -o Vgdr_harq_mgr \
	  $(HARQ_MGR_VLT) $(HARQ_MGR_RTL) $(abspath $(HARQ_MGR_TB))
