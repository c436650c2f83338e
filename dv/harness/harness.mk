HARNESS_DIR := dv/harness
HARNESS_LANES ?= 384
HARNESS_JOBS ?= 4
HARNESS_SEED ?= 1
HARNESS_RUN_ARGS := +verilator+rand+reset+2

HARNESS_SRCS := $(addprefix $(HARNESS_DIR)/,gdr_main.cpp gdr_sim.cpp gdr_axi_mem.cpp \
  gdr_reg_bus.cpp gdr_stream.cpp gdr_stimulus.cpp gdr_env.cpp gdr_tests.cpp gdr_tests_cover.cpp gdr_traffic.cpp \
  gdr_throughput.cpp gdr_latency.cpp gdr_tests_spec.cpp gdr_tests_sched.cpp gdr_tests_reverse.cpp \
  gdr_tests_flush_flag.cpp gdr_tests_harq_free.cpp gdr_tests_share.cpp gdr_tests_deep.cpp \
  gdr_tests_defects.cpp gdr_tests_stream_edges.cpp gdr_tests_config_writes.cpp)
# scheduler events for the latency split, bound into gdr_sched
HARNESS_PROBES := $(HARNESS_DIR)/gdr_latency_probe.sv
HARNESS_HDRS := $(wildcard $(HARNESS_DIR)/*.h) $(wildcard dv/model/*.h) $(wildcard sw/*.h)
HARNESS_MODEL_SRCS := $(wildcard dv/model/*.cpp)
HARNESS_RTL := $(wildcard rtl/*.sv rtl/*.svh)
HARNESS_CFLAGS := -O2 -std=c++17 -I$(abspath $(HARNESS_DIR)) -I$(abspath dv/model) \
  -I$(abspath sw) -DGDR_LANES=$(HARNESS_LANES)

# the build's file list, or every file under rtl/ while it is missing
harness_filelist = $(if $(wildcard $(FILELIST_$(1))),$(FILELIST_$(1)),build/$(1)/rtl.f)

build/%/rtl.f: $(HARNESS_RTL)
	@mkdir -p $(dir $@)
	printf '%s\n' +incdir+rtl $(filter %_pkg.sv,$(HARNESS_RTL)) \
	  $(filter-out %_pkg.sv %.svh,$(HARNESS_RTL)) > $@

define HARNESS_BUILD
build/$(1)/gdr_harness: $(HARNESS_SRCS) $(HARNESS_DIR)/gdr_dut_$(1).cpp $(HARNESS_HDRS) \
    $(HARNESS_MODEL_SRCS) $(HARNESS_RTL) $(HARNESS_PROBES) $(call harness_filelist,$(1)) $(LINT_WAIVERS) \
    $(HARNESS_DIR)/gdr_probes.vlt
	@mkdir -p build/$(1)
	$(VERILATOR) --cc --exe --build -j $(HARNESS_JOBS) --assert \
	  --x-assign unique --x-initial unique -GLANES=$(HARNESS_LANES) \
	  $(LINT_WAIVERS) $(HARNESS_DIR)/gdr_probes.vlt -f $(call harness_filelist,$(1)) $(HARNESS_PROBES) --top-module $(TOP_$(1)) \
	  -CFLAGS "$(HARNESS_CFLAGS)" -LDFLAGS -pthread \
	  -Mdir build/$(1)/obj -o ../gdr_harness \
	  $(abspath $(HARNESS_SRCS) $(HARNESS_DIR)/gdr_dut_$(1).cpp $(HARNESS_MODEL_SRCS))
endef
$(eval $(call HARNESS_BUILD,la))
$(eval $(call HARNESS_BUILD,in))

.PHONY: harness harness-selftest
harness: build/$(VARIANT)/gdr_harness

# self-test of the bus models against C++ stand-ins for the design
HARNESS_SELFTEST := build/harness/gdr_selftest
HARNESS_VERILATOR_ROOT = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)

$(HARNESS_SELFTEST): $(HARNESS_DIR)/selftest/gdr_selftest.cpp $(HARNESS_DIR)/gdr_sim.cpp \
    $(HARNESS_DIR)/gdr_axi_mem.cpp $(HARNESS_DIR)/gdr_reg_bus.cpp $(HARNESS_DIR)/gdr_stream.cpp \
    $(HARNESS_HDRS)
	@mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -pthread -I$(HARNESS_DIR) -I$(HARNESS_VERILATOR_ROOT)/include \
	  -I$(HARNESS_VERILATOR_ROOT)/include/vltstd \
	  $(filter %.cpp,$^) $(HARNESS_VERILATOR_ROOT)/include/verilated.cpp \
	  $(HARNESS_VERILATOR_ROOT)/include/verilated_threads.cpp -o $@

harness-selftest: $(HARNESS_SELFTEST)
	$(HARNESS_SELFTEST)

UNIT_TESTS += harness-selftest

# top-level tests: variant, target name, test, seed, extra arguments
define HARNESS_TOP_TEST
.PHONY: top-$(1)-$(2)
top-$(1)-$(2): build/$(1)/gdr_harness $(6)
	build/$(1)/gdr_harness --test $(3) --seed $(4) $(5) $(HARNESS_RUN_ARGS)
TOP_TESTS_$(1) += top-$(1)-$(2)
endef

HARNESS_COMMON_TESTS := bg2_single bg1_single qm_all rv_all limited_buffer multi_cb harq_rv0rv2 \
  retx_qm_e malformed flush reset_traffic cpl_ring_full weights harq_quota harq_written_pages \
  harq_mid_malformed head_stuck iteration_cycles registers irq flush_busy fe_flood
HARNESS_LA_TESTS := axi_err_desc axi_err_llr axi_err_out axi_err_cpl axi_err_harq
HARNESS_IN_TESTS := in_interleave in_late_beats in_share pool_full16 sched_short_long_ordered
# tests that reach coverage points the ones above miss
HARNESS_COMMON_TESTS += llr_range irq_timer_limit zc_sets ring_log2 register_map weight_zero
# tests written from the interface chapter
HARNESS_COMMON_TESTS += spec_registers spec_error_status spec_irq_rules spec_flush_doorbell \
  spec_flush_all spec_disable spec_harq_in_flight spec_ring_wrap spec_desc_reserved
HARNESS_IN_TESTS += spec_in_window_read
# late beats of malformed jobs retired before them
HARNESS_IN_TESTS += in_retired_beats
# dispatch order and placement with backlogged queues
HARNESS_COMMON_TESTS += sched_short_long sched_scale_swing
# a failing last code block done before the blocks ahead of it
HARNESS_COMMON_TESTS += tb_reverse
# the HARQ-stored flag of flushed jobs at each stage
HARNESS_COMMON_TESTS += flush_flag
# freeing of HARQ chains beside another queue's dispatches
HARNESS_COMMON_TESTS += harq_free_flush
# short input beats, a failing beat of a descriptor burst, one-entry
# completion rings, quantum cuts during dispatch
HARNESS_IN_TESTS += in_short_beats
HARNESS_LA_TESTS += axi_err_desc_beat cpl_ring_one
HARNESS_COMMON_TESTS += quantum_cut
# short input beats at chain-beat, page and pool-share edges, beats dropped
# among them, and slots reused after a partial beat was held
HARNESS_IN_TESTS += in_one_llr_beats in_harq_short_beats in_chain_edges in_pool_share_split \
  in_slot_reuse_partial in_dropped_beats
# slot limits, HARQ quotas, iteration caps and idle-queue enables rewritten
# during HARQ and short-decode traffic
HARNESS_COMMON_TESTS += config_writes

$(foreach v,la in,$(foreach t,$(HARNESS_COMMON_TESTS),$(eval $(call HARNESS_TOP_TEST,$(v),$(t),$(t),$(HARNESS_SEED),))))
$(foreach t,$(HARNESS_LA_TESTS),$(eval $(call HARNESS_TOP_TEST,la,$(t),$(t),$(HARNESS_SEED),)))
$(foreach t,$(HARNESS_IN_TESTS),$(eval $(call HARNESS_TOP_TEST,in,$(t),$(t),$(HARNESS_SEED),)))

# random traffic on fixed seeds, with AXI latency and backpressure on every channel
$(eval $(call HARNESS_TOP_TEST,la,random_s1,random,1,--latency 400 --backpressure 0.3))
$(eval $(call HARNESS_TOP_TEST,la,random_s2,random,2,--latency 60 --backpressure 0.5))
$(eval $(call HARNESS_TOP_TEST,la,random_s3,random,3,--latency 200 --backpressure 0.1))
$(eval $(call HARNESS_TOP_TEST,la,random_s4,random,4,--latency 4))
$(eval $(call HARNESS_TOP_TEST,in,random_s1,random,1,--backpressure 0.3))
$(eval $(call HARNESS_TOP_TEST,in,random_s2,random,2,--backpressure 0.5))
$(eval $(call HARNESS_TOP_TEST,in,random_s3,random,3,--backpressure 0.1))
$(eval $(call HARNESS_TOP_TEST,in,random_s4,random,4,))
# several transport blocks in flight on every queue
$(eval $(call HARNESS_TOP_TEST,la,random_deep,random_deep,1,--latency 400 --backpressure 0.3))
$(eval $(call HARNESS_TOP_TEST,in,random_deep,random_deep,1,--backpressure 0.3))
$(eval $(call HARNESS_TOP_TEST,la,flush_s2,flush,2,--latency 200 --backpressure 0.3))
$(eval $(call HARNESS_TOP_TEST,in,flush_s2,flush,2,--backpressure 0.3))
$(eval $(call HARNESS_TOP_TEST,la,flush_flag_bp,flush_flag,2,--latency 200 --backpressure 0.3))
$(eval $(call HARNESS_TOP_TEST,in,flush_flag_bp,flush_flag,2,--backpressure 0.3))
$(eval $(call HARNESS_TOP_TEST,la,harq_free_flush_lat,harq_free_flush,1,--latency 200))
$(eval $(call HARNESS_TOP_TEST,la,harq_free_flush_bp,harq_free_flush,1,--backpressure 0.3))
$(eval $(call HARNESS_TOP_TEST,la,reset_traffic_s2,reset_traffic,2,--latency 400 --backpressure 0.3))
$(eval $(call HARNESS_TOP_TEST,in,reset_traffic_s2,reset_traffic,2,--backpressure 0.3))

# a short flood run against the fairness targets
.PHONY: top-la-fair top-in-fair
top-la-fair: build/la/gdr_harness
	build/la/gdr_harness --fair --flood-queue 0 --offered 4.0 --blocks 240 --seed 1 $(HARNESS_RUN_ARGS)
top-in-fair: build/in/gdr_harness
	build/in/gdr_harness --fair --flood-queue 0 --offered 4.0 --blocks 240 --seed 1 $(HARNESS_RUN_ARGS)
TOP_TESTS_la += top-la-fair
TOP_TESTS_in += top-in-fair

# every vector file written by make vectors
HARNESS_VECTOR_FILES := bg2_single bg1_z384_qm8_rv0rv2 multi_cb crc16_small qm_rv_sweep limited_buffer

vec/bg2_single.bin:
	$(MAKE) vectors

define HARNESS_VECTOR_TEST
.PHONY: top-$(1)-vectors
top-$(1)-vectors: build/$(1)/gdr_harness vec/bg2_single.bin
	set -e; for file in $(HARNESS_VECTOR_FILES); do \
	  build/$(1)/gdr_harness --vectors vec/$$$$file.bin --queues 4 --weights 3,1,2,1 --seed 1 \
	    $(HARNESS_RUN_ARGS); \
	done
TOP_TESTS_$(1) += top-$(1)-vectors
endef
$(eval $(call HARNESS_VECTOR_TEST,la))
$(eval $(call HARNESS_VECTOR_TEST,in))

# look-aside against inline throughput at 400 cycles of memory latency, and the
# customer's vector command on both builds, outside CI
.PHONY: throughput
throughput: build/la/gdr_harness build/in/gdr_harness vec/bg2_single.bin
	$(PYTHON) scripts/throughput.py
