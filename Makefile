VARIANT ?= la
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS ?= yosys

TOP_la := gdr_top_la
TOP_in := gdr_top_in
FILELIST_la := rtl/gdr_la.f
FILELIST_in := rtl/gdr_in.f
LINT_WAIVERS := dv/lint/waivers.vlt

UNIT_TESTS :=
# test binaries that more than one target runs; CI builds them before the parallel runs
UNIT_SHARED_BINS :=
TOP_TESTS_la :=
TOP_TESTS_in :=
MEASUREMENTS :=

include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/model/unit.mk)
include $(wildcard dv/harness/harness.mk)
include $(wildcard syn/synth.mk)
include $(wildcard syn/synth_base.mk)
include $(wildcard dv/gatesim/gatesim.mk)
include $(wildcard syn/pnr/pnr.mk)
include $(wildcard dv/formal/formal.mk)
include $(wildcard dv/coverage/coverage.mk)

.PHONY: all lint lint-la lint-in lint-format elab elab-la elab-in test test-list vectors schedule cycles mutants ci clean

all: lint elab test

# lint: verilator -Wall and slang on each shipped build
lint: lint-la lint-in lint-format

# every rtl file in verible's default format
lint-format:
	@status=0; for file in $(sort $(wildcard rtl/*.sv)); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

define lint_rule
lint-$(1):
	$$(VERILATOR) --lint-only -Wall $$(LINT_WAIVERS) -f $$(FILELIST_$(1)) --top-module $$(TOP_$(1))
	$$(SLANG) -f $$(FILELIST_$(1)) --top $$(TOP_$(1)) --error-limit=50
endef

# elab: yosys elaborates the whole build; any latch, loop, undriven or multiply driven net fails
elab:
	$(MAKE) --no-print-directory -j2 elab-la elab-in

define elab_rule
elab-$(1):
	@mkdir -p build/elab
	$$(YOSYS) -q -l build/elab/$(1).log -p "read_slang -f $$(FILELIST_$(1)) --top $$(TOP_$(1)); \
	  hierarchy -top $$(TOP_$(1)); proc; \
	  select -assert-none t:\$$$$dlatch t:\$$$$adlatch t:\$$$$dlatchsr t:\$$$$sr; \
	  flatten; check -assert"
	@echo "elab-$(1): clean"
endef

$(foreach variant,la in,$(eval $(call lint_rule,$(variant))))
$(foreach variant,la in,$(eval $(call elab_rule,$(variant))))

# test: unit tests and the top-level suite of one build
test:
	$(PYTHON) scripts/run_suite.py $(UNIT_TESTS) $(TOP_TESTS_$(VARIANT))

test-list:
	@echo $(UNIT_TESTS) $(TOP_TESTS_$(VARIANT))

vectors:
	$(PYTHON) scripts/gen_vectors.py --out vec

schedule:
	$(PYTHON) scripts/gen_schedule.py

# cycles per iteration of the engine against 1.15 times the circulants
cycles: $(ENGINE_CYCLES_TARGETS)

# deliberate one-line faults, each applied to a copy and run against its unit's test
mutants:
	$(PYTHON) scripts/mutants.py run

# the continuous-integration entry point: the harness builds, the vectors and the
# unit binaries shared by several targets come first, so the parallel runs that
# use them never build them twice or at the same time
ci:
	$(PYTHON) scripts/run_suite.py --jobs 3 --timeout 5400 build/la/gdr_harness build/in/gdr_harness vectors \
	  $(UNIT_SHARED_BINS) :: \
	  mutants elab-la elab-in lint-la lint-in lint-format bler-smoke $(UNIT_TESTS) $(TOP_TESTS_la) $(TOP_TESTS_in) \
	  $(addprefix formal-,$(FORMAL_SHORT)) $(FORMAL_SIM_TARGETS)

clean:
	rm -rf build vec
