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

# the look-aside build of the units whose prefetch and reservation logic exists only there
SYNTH_LA_UNITS := gdr_sched gdr_llr_pool gdr_queue_mgr
SYNTH_LA_TARGETS := $(patsubst %,synth-unit-%_la,$(SYNTH_LA_UNITS))

.PHONY: synth $(SYNTH_TARGETS) $(SYNTH_LA_TARGETS) synth-top-la synth-top-in synth-unit-gdr_top_la \
  synth-unit-gdr_top_in

synth: $(SYNTH_TARGETS) $(SYNTH_LA_TARGETS)

# run name, top module, parameters; a run with negative slack fails after printing its line
define SYNTH_RUN
@mkdir -p build/synth/$(1)
@GDR_TOP=$(2) GDR_RUN=$(1) GDR_PARAMS="$(3)" GDR_KEEP="$(SYNTH_KEEP_$(1))" $(YOSYS) -q -l build/synth/$(1)/yosys.log \
  -c syn/synth_unit.tcl
@GDR_TOP=$(2) GDR_RUN=$(1) $(OPENROAD) -no_init -no_splash -exit syn/sta_unit.tcl \
  > build/synth/$(1)/sta.log 2>&1
@cells=$$(awk '$$3 == "cells" { print $$1; exit }' build/synth/$(1)/stat.txt); \
  macros=$$(awk '$$NF ~ /^fake(ram|regfile)/ { n += $$1 } END { print n + 0 }' build/synth/$(1)/stat.txt); \
  slack=$$(awk '$$1 == "worst" && $$2 == "slack" { print $$3 }' build/synth/$(1)/sta.log); \
  test -n "$$cells" && test -n "$$slack" || { echo "synth $(1): no result"; exit 1; }; \
  echo "synth $(1): cells $$cells, macros $$macros, worst slack $$slack ps"; \
  $(if $(SYNTH_ENDPOINTS_$(1)),awk '$$NF ~ /^-?[0-9.]+$$/ { print $$NF " " $$1 " " $$3 }' build/synth/$(1)/endpoints.txt | sort -g | head -n $(SYNTH_ENDPOINTS_$(1));) \
  test "$$slack" -ge 0
endef

$(SYNTH_TARGETS) synth-unit-gdr_top_la synth-unit-gdr_top_in: synth-unit-%:
	$(call SYNTH_RUN,$*,$*,$(SYNTH_PARAMS_$*))

$(SYNTH_LA_TARGETS): synth-unit-%_la:
	$(call SYNTH_RUN,$*_la,$*,$(filter-out INLINE=%,$(SYNTH_PARAMS_$*)) INLINE=0)

# whole tops at the layout configuration, one at a time: each takes several GB
SYNTH_PARAMS_gdr_top_la := LANES=96
SYNTH_PARAMS_gdr_top_in := LANES=96 HARQ_BYTES=262144
SYNTH_ENDPOINTS_gdr_top_la := 20
SYNTH_ENDPOINTS_gdr_top_in := 20
# the units of the core that have unit runs are mapped on their own, then flattened
SYNTH_KEEP_UNITS := gdr_regs gdr_queue_mgr gdr_job_parser gdr_sched gdr_llr_pool gdr_rate_recovery \
  gdr_harq_mgr gdr_ldpc_core gdr_out_packer
SYNTH_KEEP_gdr_top_la := $(SYNTH_KEEP_UNITS)
SYNTH_KEEP_gdr_top_in := $(SYNTH_KEEP_UNITS)

synth-top-la: synth-unit-gdr_top_la
synth-top-in: synth-unit-gdr_top_in

# one engine alone, 96 lanes unless ENGINE_LANES is given, failing on negative slack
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
	  echo "synth engine, $(ENGINE_LANES) lanes: cells $$cells, worst slack $$slack ps"; \
	  head -n 12 build/synth_engine/endpoints_$(ENGINE_LANES).txt; \
	  test "$$slack" -ge 0
