VERILATOR ?= verilator
QUEUE_MGR_BUILD ?= build/unit/queue_mgr
QUEUE_MGR_OPT ?= -O2
QUEUE_MGR_RTL := rtl/gdr_pkg.sv rtl/gdr_ram_1r1w.sv rtl/gdr_irq_coalesce.sv rtl/gdr_queue_ring.sv \
  rtl/gdr_queue_fetch.sv rtl/gdr_queue_mgr.sv
QUEUE_MGR_TB := dv/unit/queue_mgr/tb.cpp
QUEUE_MGR_VLT := dv/unit/queue_mgr/waivers.vlt

# one build per variant, named by INLINE
QUEUE_MGR_BUILDS := 0 1
QUEUE_MGR_BINS := $(foreach b,$(QUEUE_MGR_BUILDS),$(QUEUE_MGR_BUILD)/$(b)/Vgdr_queue_mgr)

UNIT_SHARED_BINS += $(QUEUE_MGR_BINS)

UNIT_TESTS += unit-queue_mgr unit-queue_mgr-stats_carry unit-queue_mgr-cpl_ring_full16

.PHONY: unit-queue_mgr unit-queue_mgr-stats_carry unit-queue_mgr-cpl_ring_full16
unit-queue_mgr: $(QUEUE_MGR_BINS)
	@status=0; for bin in $(QUEUE_MGR_BINS); do $$bin +verilator+rand+reset+2 || status=1; done; \
	  exit $$status

# statistics counters of every queue past 2^16 and 2^17, back to back across each carry
unit-queue_mgr-stats_carry: $(QUEUE_MGR_BINS)
	@for bin in $(QUEUE_MGR_BINS); do $$bin +verilator+rand+reset+2 +case=stats_carry || exit 1; done

# completion rings of 2^16, 2^15 and one entry that software never consumes (look-aside)
unit-queue_mgr-cpl_ring_full16: $(QUEUE_MGR_BUILD)/0/Vgdr_queue_mgr
	@$< +verilator+rand+reset+2 +case=cpl_ring $(if $(QUEUE_MGR_SEED),+seed=$(QUEUE_MGR_SEED))

$(QUEUE_MGR_BUILD)/%/Vgdr_queue_mgr: $(QUEUE_MGR_RTL) $(QUEUE_MGR_TB) $(QUEUE_MGR_VLT) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 -Wall --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module gdr_queue_mgr -GINLINE=$* \
	  -CFLAGS "$(QUEUE_MGR_OPT) -std=c++17 -DTB_INLINE=$*" \
	  --Mdir $(@D) -o Vgdr_queue_mgr \
	  $(QUEUE_MGR_VLT) $(QUEUE_MGR_RTL) $(abspath $(QUEUE_MGR_TB))
