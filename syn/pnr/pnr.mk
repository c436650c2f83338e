# layout of each unit by the OpenROAD flow
# the engine, rate recovery, LLR pool, scheduler, output packer and queue manager
# are laid out as their submodules (doc/timing.rst, Layout)
PNR_ENGINE := ldpc_fetch ldpc_sched ldpc_lane_array ldpc_readout
PNR_FRONT := rr_setup rr_position rr_deinterleave rr_combine rr_stage_bank rr_stage_read rr_harq_buf \
  rr_writeback
PNR_HARQ := harq_sram harq_mgr
PNR_POOL := pool_store pool_pack pool_alloc pool_share pool_share_la pool_release
PNR_SCHED := sched_fetch sched_admit sched_dwrr_queue sched_dwrr_pick
PNR_OUT := out_slots out_deseg_ctrl out_deseg_carry out_gather out_deseg_crc out_deseg_beat out_order out_cpl
PNR_HOST := regs job_parser_front job_parser_back queue_fetch queue_fetch_la queue_ring irq_coalesce
PNR_BUS := axil_slave apb_slave axi_rd axi_wr llr_fetch harq_axi stream_ingress stream_egress
PNR_UNITS ?= $(PNR_HOST) $(PNR_BUS) $(PNR_HARQ) $(PNR_POOL) $(PNR_SCHED) $(PNR_OUT) $(PNR_ENGINE) $(PNR_FRONT)
PNR_CORES ?= 3
PNR_TARGETS := $(addprefix pnr-,$(PNR_UNITS))
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk GDR_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES) WORK_HOME=.

.PHONY: pnr $(PNR_TARGETS) $(addprefix pnr-synth-,$(PNR_UNITS)) $(addprefix pnr-latency-,$(PNR_UNITS))

# one unit at a time
pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	  $(PYTHON) syn/pnr/report.py $(PNR_UNITS); exit $$(( $${status:-0} | $$? ))

$(PNR_TARGETS): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p build/pnr/$*
	cd build/pnr/$* && $(PNR_FLOW) GDR_UNIT=$* > flow.log 2>&1 || { tail -20 flow.log; exit 1; }
	$(PYTHON) syn/pnr/report.py $*

# synthesis alone, for the cell count
# It runs in a folder of its own, because the flow writes the port latency of
# the time into the synthesis SDC and a later layout would keep it.
$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%:
	@mkdir -p build/pnr/$*-synth
	cd build/pnr/$*-synth && $(PNR_FLOW) GDR_UNIT=$* synth > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	@awk '$$NF == "cells" { print "$*: " $$1 " cells" } /fake/ { print "$*: " $$1 " x " $$3 }' build/pnr/$*-synth/reports/asap7/gdr_$*/base/synth_stat.txt

# clock insertion delay, from a tree built without timing repair, for GDR_IO_LATENCY
$(addprefix pnr-latency-,$(PNR_UNITS)): pnr-latency-%:
	@mkdir -p build/pnr/$*-latency
	cd build/pnr/$*-latency && $(PNR_FLOW) GDR_UNIT=$* SKIP_CTS_REPAIR_TIMING=1 cts > flow.log 2>&1 || { tail -20 flow.log; exit 1; }
	cd build/pnr/$*-latency && $(PNR_FLOW) GDR_UNIT=$* RUN_SCRIPT=$(CURDIR)/syn/pnr/latency.tcl run > latency.log 2>&1 || { tail -20 latency.log; exit 1; }
	@sed -n '/^Clock core_clock/,/skew/p' build/pnr/$*-latency/latency.log
