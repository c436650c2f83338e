# unit synthesis and timing
YOSYS ?= yosys
OPENROAD ?= openroad

SYNTH_UNITS := gdr_sched gdr_llr_pool gdr_stream_ingress gdr_rate_recovery gdr_harq_mgr \
  gdr_harq_sram gdr_out_packer gdr_stream_egress gdr_crc gdr_job_parser gdr_queue_mgr gdr_regs

SYNTH_PARAMS_gdr_sched := INLINE=1
SYNTH_PARAMS_gdr_llr_pool := INLINE=1
SYNTH_PARAMS_gdr_rate_recovery := LANES=96
SYNTH_PARAMS_gdr_harq_mgr := PAGE_COUNT=1024
SYNTH_PARAMS_gdr_harq_sram := PAGE_COUNT=128
SYNTH_PARAMS_gdr_out_packer := LANES=96
SYNTH_PARAMS_gdr_job_parser := LANES=96
SYNTH_PARAMS_gdr_queue_mgr := INLINE=1
SYNTH_PARAMS_gdr_regs := LANES=96

SYNTH_TARGETS := $(addprefix synth-unit-,$(SYNTH_UNITS))

.PHONY: synth $(SYNTH_TARGETS)

synth: $(SYNTH_TARGETS)

# a unit with negative slack fails its target after printing its line
$(SYNTH_TARGETS): synth-unit-%:
	@mkdir -p build/synth/$*
	@GDR_TOP=$* GDR_PARAMS="$(SYNTH_PARAMS_$*)" $(YOSYS) -q -l build/synth/$*/yosys.log \
	  -c syn/synth_unit.tcl
	@GDR_TOP=$* $(OPENROAD) -no_init -no_splash -exit syn/sta_unit.tcl > build/synth/$*/sta.log 2>&1
	@cells=$$(awk '$$3 == "cells" { print $$1; exit }' build/synth/$*/stat.txt); \
	  slack=$$(awk '$$1 == "worst" && $$2 == "slack" { print $$3 }' build/synth/$*/sta.log); \
	  test -n "$$cells" && test -n "$$slack" || { echo "synth $*: no result"; exit 1; }; \
	  echo "synth $*: cells $$cells, worst slack $$slack ps"; \
	  test "$$slack" -ge 0
