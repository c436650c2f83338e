# unit synthesis and timing
YOSYS ?= yosys
OPENROAD ?= openroad

SYNTH_UNITS := gdr_sched gdr_llr_pool gdr_stream_ingress gdr_rate_recovery gdr_harq_mgr \
  gdr_harq_sram gdr_out_packer gdr_stream_egress gdr_crc gdr_job_parser gdr_queue_mgr gdr_regs \
  gdr_axi_rd gdr_axi_wr gdr_llr_fetch gdr_harq_axi gdr_harq_la_synth

SYNTH_PARAMS_gdr_sched := INLINE=1
SYNTH_PARAMS_gdr_llr_pool := INLINE=1
SYNTH_PARAMS_gdr_rate_recovery := LANES=96
SYNTH_PARAMS_gdr_harq_mgr := PAGE_COUNT=1024
SYNTH_PARAMS_gdr_harq_sram := PAGE_COUNT=128
SYNTH_PARAMS_gdr_out_packer := LANES=96
SYNTH_PARAMS_gdr_job_parser := LANES=96
SYNTH_PARAMS_gdr_queue_mgr := INLINE=1
SYNTH_PARAMS_gdr_regs := LANES=96
# manager and card-memory back end together, as in the look-aside top
SYNTH_PARAMS_gdr_harq_la_synth := PAGE_COUNT=8192
SYNTH_ENDPOINTS_gdr_harq_la_synth := 22

SYNTH_TARGETS := $(addprefix synth-unit-,$(SYNTH_UNITS))

.PHONY: synth $(SYNTH_TARGETS) synth-top-la synth-top-in synth-unit-gdr_top_la synth-unit-gdr_top_in

synth: $(SYNTH_TARGETS)

# a unit with negative slack fails its target after printing its line
$(SYNTH_TARGETS) synth-unit-gdr_top_la synth-unit-gdr_top_in: synth-unit-%:
	@mkdir -p build/synth/$*
	@GDR_TOP=$* GDR_PARAMS="$(SYNTH_PARAMS_$*)" $(YOSYS) -q -l build/synth/$*/yosys.log \
	  -c syn/synth_unit.tcl
	@GDR_TOP=$* $(OPENROAD) -no_init -no_splash -exit syn/sta_unit.tcl > build/synth/$*/sta.log 2>&1
	@cells=$$(awk '$$3 == "cells" { print $$1; exit }' build/synth/$*/stat.txt); \
	  macros=$$(awk '$$NF ~ /^fake(ram|regfile)/ { n += $$1 } END { print n + 0 }' build/synth/$*/stat.txt); \
	  slack=$$(awk '$$1 == "worst" && $$2 == "slack" { print $$3 }' build/synth/$*/sta.log); \
	  test -n "$$cells" && test -n "$$slack" || { echo "synth $*: no result"; exit 1; }; \
	  echo "synth $*: cells $$cells, macros $$macros, worst slack $$slack ps"; \
	  $(if $(SYNTH_ENDPOINTS_$*),head -n $(SYNTH_ENDPOINTS_$*) build/synth/$*/endpoints.txt;) \
	  test "$$slack" -ge 0

# whole tops at the layout configuration, one at a time: each takes several GB
SYNTH_PARAMS_gdr_top_la := LANES=96
SYNTH_PARAMS_gdr_top_in := LANES=96 HARQ_BYTES=262144
SYNTH_ENDPOINTS_gdr_top_la := 22
SYNTH_ENDPOINTS_gdr_top_in := 22

synth-top-la: synth-unit-gdr_top_la
synth-top-in: synth-unit-gdr_top_in

# one engine alone, 96 lanes unless ENGINE_LANES is given
ENGINE_LANES ?= 96

.PHONY: synth-engine

synth-engine:
	@mkdir -p build/synth_engine
	@GDR_LANES=$(ENGINE_LANES) $(YOSYS) -q -l build/synth_engine/yosys_$(ENGINE_LANES).log \
	  -c syn/synth_engine.tcl
	@GDR_LANES=$(ENGINE_LANES) $(OPENROAD) -no_init -no_splash -exit syn/sta_engine.tcl \
	  > build/synth_engine/sta_$(ENGINE_LANES).log 2>&1
	@cells=$$(awk '$$3 == "cells" { print $$1; exit }' build/synth_engine/stat_$(ENGINE_LANES).txt); \
	  slack=$$(awk '$$1 == "worst" && $$2 == "slack" { print $$3 }' build/synth_engine/sta_$(ENGINE_LANES).log); \
	  test -n "$$cells" && test -n "$$slack" || { echo "synth engine: no result"; exit 1; }; \
	  echo "synth engine, $(ENGINE_LANES) lanes: cells $$cells, worst slack $$slack ps"
