VERILATOR ?= verilator
SCHED_BUILD ?= build/unit/sched
SCHED_OPT ?= -O2
SCHED_SEED ?= 1
SCHED_RTL := rtl/gdr_pkg.sv rtl/gdr_sched_pkg.sv rtl/gdr_ram_1r1w.sv rtl/gdr_sched_dwrr_queue.sv \
  rtl/gdr_sched_dwrr_pick.sv rtl/gdr_sched_dwrr.sv rtl/gdr_sched_admit.sv rtl/gdr_sched_fetch.sv \
  rtl/gdr_sched.sv dv/unit/sched/gdr_sched_tb.sv
SCHED_TB := dv/unit/sched/tb.cpp
SCHED_VLT := dv/unit/sched/waivers.vlt

# one build per variant: in (inline) and la (look-aside, with the llr prefetch)
SCHED_BINS := $(SCHED_BUILD)/in/Vgdr_sched_tb $(SCHED_BUILD)/la/Vgdr_sched_tb
UNIT_SHARED_BINS += $(SCHED_BINS)

UNIT_TESTS += unit-sched unit-sched-early_stop unit-sched-front_end unit-sched-limit_change \
  unit-sched-slot_limit_change

.PHONY: unit-sched unit-sched-early_stop unit-sched-front_end unit-sched-limit_change \
  unit-sched-slot_limit_change
unit-sched: $(SCHED_BINS)
	@for bin in $(SCHED_BINS); do $$bin +verilator+rand+reset+2 +seed=$(SCHED_SEED) || exit 1; done

# shares and rules of weighted queues that are all bound by the front end
unit-sched-front_end: $(SCHED_BINS)
	@for bin in $(SCHED_BINS); do $$bin +verilator+rand+reset+2 +seed=$(SCHED_SEED) +front_end_shares || exit 1; done

# engine shares of weighted queues whose decodes end far below their estimates
unit-sched-early_stop: $(SCHED_BINS)
	@for bin in $(SCHED_BINS); do $$bin +verilator+rand+reset+2 +seed=$(SCHED_SEED) +early_stop_shares || exit 1; done

# cuts of both quanta against charges above the new cap and rounds below the new floor
unit-sched-limit_change: $(SCHED_BINS)
	@for bin in $(SCHED_BINS); do $$bin +verilator+rand+reset+2 +seed=$(SCHED_SEED) +limit_change || exit 1; done

# slot limits and enables rewritten while reservations are made
unit-sched-slot_limit_change: $(SCHED_BINS)
	@for bin in $(SCHED_BINS); do $$bin +verilator+rand+reset+2 +seed=$(SCHED_SEED) +slot_limit_change || exit 1; done

$(SCHED_BUILD)/%/Vgdr_sched_tb: $(SCHED_RTL) $(SCHED_TB) $(SCHED_VLT) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 -Wall --assert --x-assign unique --x-initial unique -Irtl \
	  --top-module gdr_sched_tb -GINLINE=$(if $(filter in,$*),1,0) \
	  -CFLAGS "$(SCHED_OPT) -DTB_INLINE=$(if $(filter in,$*),1,0)" \
	  --Mdir $(@D) -o Vgdr_sched_tb \
	  $(SCHED_VLT) $(SCHED_RTL) $(abspath $(SCHED_TB))
