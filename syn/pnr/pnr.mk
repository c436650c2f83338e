# layout of each unit by the OpenROAD flow
PNR_UNITS ?= harq_sram regs harq_mgr out_packer llr_pool rate_recovery ldpc_core queue_mgr sched
PNR_CORES ?= 3
PNR_TARGETS := $(addprefix pnr-,$(PNR_UNITS))
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk GDR_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES) WORK_HOME=.

.PHONY: pnr $(PNR_TARGETS) $(addprefix pnr-synth-,$(PNR_UNITS))

# one unit at a time, smallest first
pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	  $(PYTHON) syn/pnr/report.py $(PNR_UNITS); exit $$(( $${status:-0} | $$? ))

$(PNR_TARGETS): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p build/pnr/$*
	cd build/pnr/$* && $(PNR_FLOW) GDR_UNIT=$* > flow.log 2>&1 || { tail -20 flow.log; exit 1; }
	$(PYTHON) syn/pnr/report.py $*

# synthesis alone, for the cell count
$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%:
	@mkdir -p build/pnr/$*
	cd build/pnr/$* && $(PNR_FLOW) GDR_UNIT=$* synth > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	@awk '$$NF == "cells" { print "$*: " $$1 " cells" } /fake/ { print "$*: " $$1 " x " $$3 }' build/pnr/$*/reports/asap7/gdr_$*/base/synth_stat.txt
