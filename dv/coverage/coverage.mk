COVERAGE_DIR ?= build/coverage
# coverage points keep the shifter node arrays whole, which verilator then reports as a loop
COVERAGE_FLAGS ?= --coverage-line --coverage-toggle --coverage-user -Wno-UNOPTFLAT
# Toggle points of the 384-lane tops make a model that takes over half an hour to compile,
# so the top-level builds collect lines, branches and cover points only. The one-time
# initialisation code, which declares every point, is compiled without optimisation.
COVERAGE_TOP_FLAGS ?= --coverage-line --coverage-user -Wno-UNOPTFLAT \
  -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_FAST=-O1
COVERAGE_JOBS ?= 2
VERILATOR_COVERAGE ?= verilator_coverage

# every RTL test of both builds; the model and harness self-tests have no RTL.
# The cover points of the job space are bound into the top-level builds only.
COVERAGE_UNIT_TARGETS ?= $(filter-out unit-model harness-selftest bler-reference,$(UNIT_TESTS)) \
  $(FORMAL_SIM_TARGETS)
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

# Both instrumented models and the vectors are built before any test runs, so
# parallel targets never build them twice. A build takes close to half an hour.
coverage-top: coverage-tree
	$(COVERAGE_ENV) VERILATOR="$(VERILATOR) $(COVERAGE_TOP_FLAGS)" $(COVERAGE_SUITE) --timeout 5400 \
	  --make-args "-C $(COVERAGE_DIR)/tree FILELIST_la=cov_la.f FILELIST_in=cov_in.f" \
	  build/la/gdr_harness build/in/gdr_harness vec/bg2_single.bin :: $(COVERAGE_TOP_TARGETS)

coverage-unit: coverage-tree
	$(COVERAGE_ENV) VERILATOR="$(VERILATOR) $(COVERAGE_FLAGS)" $(COVERAGE_SUITE) \
	  --make-args "-C $(COVERAGE_DIR)/tree" $(COVERAGE_UNIT_TARGETS)

# fails when a unit below the target has no reason in the Exclusions table of the docs
coverage-report:
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null
	@status=0; $(PYTHON) dv/coverage/report.py $(COVERAGE_DIR)/merged.dat --exclusions doc/verification.rst \
	  --uncovered $(COVERAGE_DIR)/uncovered.txt > $(COVERAGE_DIR)/report.txt || status=1; \
	cat $(COVERAGE_DIR)/report.txt; exit $$status

# The CI run collects lines, branches and cover points of the unit tests, the
# proof wrappers and both top-level suites, in a tree of its own. The unit tests
# run while the two top-level models build.
COVERAGE_CI_DIR ?= build/coverage-ci
COVERAGE_CI_JOBS ?= 3
COVERAGE_CI_FLAGS ?= $(COVERAGE_TOP_FLAGS)
# the flood runs take over six minutes each and reach nothing the other tests miss
COVERAGE_CI_TOP_TARGETS ?= $(filter-out top-la-fair top-in-fair,$(COVERAGE_TOP_TARGETS))

.PHONY: coverage-ci
coverage-ci:
	@start=$$(date +%s); rm -rf $(COVERAGE_CI_DIR)/data; status=0; \
	$(MAKE) --no-print-directory coverage-tree COVERAGE_DIR=$(COVERAGE_CI_DIR) && \
	GDR_COVERAGE_DIR=$(abspath $(COVERAGE_CI_DIR)/data) VERILATOR="$(VERILATOR) $(COVERAGE_CI_FLAGS)" \
	  $(PYTHON) scripts/run_suite.py --jobs $(COVERAGE_CI_JOBS) --timeout 3600 \
	  --make-args "-C $(COVERAGE_CI_DIR)/tree FILELIST_la=cov_la.f FILELIST_in=cov_in.f" \
	  build/la/gdr_harness build/in/gdr_harness vec/bg2_single.bin $(COVERAGE_UNIT_TARGETS) :: \
	  $(COVERAGE_CI_TOP_TARGETS) || status=1; \
	$(MAKE) --no-print-directory coverage-report COVERAGE_DIR=$(COVERAGE_CI_DIR) || status=1; \
	echo "coverage-ci: $$(( $$(date +%s) - start )) s"; exit $$status
