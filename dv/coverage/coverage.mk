COVERAGE_DIR ?= build/coverage
# coverage points keep the shifter node arrays whole, which verilator then reports as a loop
COVERAGE_FLAGS ?= --coverage-line --coverage-toggle --coverage-user -Wno-UNOPTFLAT
# toggle points of the 384-lane tops make a model that takes over half an hour to compile,
# so the top-level builds collect lines, branches and cover points only
COVERAGE_TOP_FLAGS ?= --coverage-line --coverage-user -Wno-UNOPTFLAT
COVERAGE_JOBS ?= 2
VERILATOR_COVERAGE ?= verilator_coverage

# every RTL test of both builds; the model and harness self-tests have no RTL.
# The cover points of the job space are bound into the top-level builds only.
COVERAGE_UNIT_TARGETS ?= $(filter-out unit-model harness-selftest,$(UNIT_TESTS)) $(FORMAL_SIM_TARGETS)
COVERAGE_TOP_TARGETS ?= $(TOP_TESTS_la) $(TOP_TESTS_in)

COVERAGE_ENV = GDR_COVERAGE_DIR=$(abspath $(COVERAGE_DIR)/data)
COVERAGE_SUITE = $(PYTHON) scripts/run_suite.py --jobs $(COVERAGE_JOBS)

.PHONY: coverage coverage-tree coverage-top coverage-unit coverage-report

# The suites run in a tree of links under build/, so the instrumented models
# never replace the ones that make test builds. A failing test keeps its data.
coverage:
	@start=$$(date +%s); rm -rf $(COVERAGE_DIR)/data; status=0; \
	$(MAKE) --no-print-directory coverage-top || status=1; \
	$(MAKE) --no-print-directory coverage-unit || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s"; exit $$status

coverage-tree:
	@mkdir -p $(COVERAGE_DIR)/tree $(COVERAGE_DIR)/data
	@for item in Makefile rtl dv scripts sw syn; do \
	  ln -sfn $(CURDIR)/$$item $(COVERAGE_DIR)/tree/$$item; done
	@for variant in la in; do \
	  list=$(COVERAGE_DIR)/tree/cov_$$variant.f; \
	  { cat rtl/gdr_$$variant.f; echo dv/coverage/gdr_func_cov.sv; } > $$list.new; \
	  cmp -s $$list.new $$list && rm $$list.new || mv $$list.new $$list; done

coverage-top: coverage-tree
	$(COVERAGE_ENV) VERILATOR="$(VERILATOR) $(COVERAGE_TOP_FLAGS)" $(COVERAGE_SUITE) \
	  --make-args "-C $(COVERAGE_DIR)/tree FILELIST_la=cov_la.f FILELIST_in=cov_in.f" $(COVERAGE_TOP_TARGETS)

coverage-unit: coverage-tree
	$(COVERAGE_ENV) VERILATOR="$(VERILATOR) $(COVERAGE_FLAGS)" $(COVERAGE_SUITE) \
	  --make-args "-C $(COVERAGE_DIR)/tree" $(COVERAGE_UNIT_TARGETS)

coverage-report:
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat
	$(PYTHON) dv/coverage/report.py $(COVERAGE_DIR)/merged.dat \
	  --uncovered $(COVERAGE_DIR)/uncovered.txt > $(COVERAGE_DIR)/report.txt
	@cat $(COVERAGE_DIR)/report.txt
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null
