# one configuration for every unit; GDR_UNIT selects the top and its parameters
ifndef GDR_ROOT
GDR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
endif
GDR_UNIT ?= harq_sram

# a run of a module in its other build gives the module here
GDR_TOP_queue_fetch_la = queue_fetch
GDR_TOP_pool_share_la = pool_share

export PLATFORM = asap7
export DESIGN_NAME = gdr_$(or $(GDR_TOP_$(GDR_UNIT)),$(GDR_UNIT))
export DESIGN_NICKNAME = gdr_$(GDR_UNIT)

# layout sizes; see the layout section of doc/timing.rst for the reasons
GDR_PARAMS_harq_mgr = PAGE_COUNT 64 NUM_CTX 2 PREFETCH_PAGES 8 AHEAD_ENTRIES 4 AHEAD_PER_QUEUE 2
GDR_PARAMS_harq_sram = PAGE_COUNT 128
GDR_PARAMS_regs = LANES 96
GDR_PARAMS_queue_fetch = INLINE 1
GDR_PARAMS_ldpc_lane_array = LANES 16
GDR_PARAMS_ldpc_readout = LANES 16
GDR_PARAMS_rr_harq_buf = LANES 16
GDR_PARAMS_rr_combine = LANES 16
GDR_PARAMS_pool_store = PAGE_COUNT 16
GDR_PARAMS_pool_alloc = PAGE_COUNT 16
GDR_PARAMS_pool_share = INLINE 1
# look-aside builds, with the descriptor request path and the forwarding check
GDR_PARAMS_queue_fetch_la = INLINE 0
GDR_PARAMS_pool_share_la = INLINE 0
# the 16 queue instances differ only in the queue number they decode
GDR_PARAMS_sched_dwrr_queue = QUEUE 0
GDR_PARAMS_out_slots = LANES 8
export VERILOG_TOP_PARAMS = $(GDR_PARAMS_$(GDR_UNIT))

GDR_PACKAGES = $(GDR_ROOT)/rtl/gdr_pkg.sv $(sort $(wildcard $(GDR_ROOT)/rtl/gdr_*_pkg.sv))
GDR_TOPS = $(wildcard $(GDR_ROOT)/rtl/gdr_top_*.sv)
export VERILOG_FILES = $(GDR_PACKAGES) \
  $(filter-out $(GDR_PACKAGES) $(GDR_TOPS),$(sort $(wildcard $(GDR_ROOT)/rtl/gdr_*.sv)))
export VERILOG_INCLUDE_DIRS = $(GDR_ROOT)/rtl
export VERILOG_DEFINES = -D GDR_ASAP7_MACROS
export SDC_FILE = $(GDR_ROOT)/syn/pnr/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# macros of the RAM wrappers
GDR_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(GDR_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GDR_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 6 6
export ADDER_MAP_FILE :=

# slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the register file has 6,818 ports, so its die is sized by the pins
GDR_UTILIZATION_regs = 30
# at 40% the macros and their halos left the macro placer no solution
GDR_UTILIZATION_harq_mgr = 20
GDR_UTILIZATION_queue_ring = 20
GDR_UTILIZATION_rr_harq_buf = 20
GDR_UTILIZATION_pool_store = 20
# few cells beside their macros
GDR_UTILIZATION_queue_fetch = 15
GDR_UTILIZATION_queue_fetch_la = 15
GDR_UTILIZATION_out_slots = 15
GDR_UTILIZATION_pool_pack = 15
# 3,727 ports
GDR_UTILIZATION_pool_share = 15
GDR_UTILIZATION_pool_share_la = 15
# 22 register-file macros, close to the HARQ buffer's 24 that found no placement at 40%
GDR_UTILIZATION_rr_stage_bank = 20
# 4,510 ports
GDR_UTILIZATION_rr_stage_read = 25
# 5,290 ports, most of them the queue configuration
GDR_UTILIZATION_sched_dwrr_pick = 20
# Port latency in ps from make pnr-latency-<unit>: the middle of the tree's range,
# or its low end for a unit with macros. The tree of such a unit is up to 230 ps
# wide and about a third faster at BC, and at the middle the outputs of the pool
# store missed hold at BC by 39 ps.
# The flow writes it into the synthesis SDC, so a unit whose figure changes is
# laid out again from an empty folder. A unit without a figure is timed against
# an ideal clock at its ports.
# flops behind the ports, from an earlier layout of the unit
GDR_IO_LATENCY_harq_sram = 800
GDR_IO_LATENCY_harq_mgr = 420
# make pnr-latency-apb_slave: 34.9 to 80.1 ps
GDR_IO_LATENCY_apb_slave = 58
# make pnr-latency-axil_slave: 55.9 to 123.8 ps
GDR_IO_LATENCY_axil_slave = 90
# make pnr-latency-stream_egress: 102.9 to 200.7 ps
GDR_IO_LATENCY_stream_egress = 152
# make pnr-latency-axi_wr: 148.1 to 282.1 ps
GDR_IO_LATENCY_axi_wr = 215
# make pnr-latency-harq_axi: 115.3 to 210.0 ps
GDR_IO_LATENCY_harq_axi = 163
# make pnr-latency-queue_fetch_la: 152.3 to 278.6 ps
GDR_IO_LATENCY_queue_fetch_la = 152
# make pnr-latency-stream_ingress: 74.4 to 163.6 ps
GDR_IO_LATENCY_stream_ingress = 119
# make pnr-latency-axi_rd: 108.6 to 211.9 ps
GDR_IO_LATENCY_axi_rd = 160
# make pnr-latency-sched_dwrr_queue: 84.3 to 167.6 ps (falling edges)
GDR_IO_LATENCY_sched_dwrr_queue = 126
# make pnr-latency-pool_store: 237.6 to 467.0 ps
GDR_IO_LATENCY_pool_store = 238
# make pnr-latency-pool_pack: 190.9 to 376.0 ps
GDR_IO_LATENCY_pool_pack = 191
# make pnr-latency-llr_fetch: 128.2 to 240.3 ps (falling edges)
GDR_IO_LATENCY_llr_fetch = 184
# make pnr-latency-job_parser_back: 129.3 to 258.7 ps
GDR_IO_LATENCY_job_parser_back = 194
# make pnr-latency-job_parser_front: 179.3 to 316.0 ps
GDR_IO_LATENCY_job_parser_front = 248
# make pnr-latency-pool_share_la: 252.3 to 427.9 ps
GDR_IO_LATENCY_pool_share_la = 340
export GDR_IO_LATENCY = $(or $(GDR_IO_LATENCY_$(GDR_UNIT)),0)

# the engine's base-graph tables and the parser's constant lookups are case
# statements and mux trees that Yosys sees as ROMs
GDR_MEMORY_MAX_BITS_ldpc_fetch = 40960
GDR_MEMORY_MAX_BITS_job_parser_front = 40960
GDR_MEMORY_MAX_BITS_job_parser_back = 40960
GDR_MEMORY_MAX_BITS_bg_rom = 40960
export SYNTH_MEMORY_MAX_BITS = $(or $(GDR_MEMORY_MAX_BITS_$(GDR_UNIT)),4096)

export CORE_UTILIZATION = $(or $(GDR_UTILIZATION_$(GDR_UNIT)),40)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY_LB_ADDON = 0.15
export SKIP_LAST_GASP = 1

# per-corner slack for the report script
export POST_FINAL_REPORT_TCL = $(GDR_ROOT)/syn/pnr/corners.tcl
