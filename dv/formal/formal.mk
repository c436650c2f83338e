FORMAL_DIR ?= build/formal
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS ?= 2
SBY ?= sby

# file and task of every proof; the sby files state the sizes and depths
FORMAL_SHORT := circ_shifter.lanes8_stages1 circ_shifter.lanes8_stages2 circ_shifter.lanes8_stages4 \
  circ_shifter.lanes13_stages3 fifo.depth1 fifo.depth3 fifo.depth4 ram.depth4 ram.depth5 \
  crc.crc24a_w8 crc.crc24b_w8 crc.crc16_w8 pool_alloc.pages4 out_order.small \
  pool_share.inline pool_share.lookaside
FORMAL_LONG := harq_alloc.pages4
FORMAL_PROOFS := $(FORMAL_SHORT) $(FORMAL_LONG)

.PHONY: formal formal-short $(addprefix formal-,$(FORMAL_PROOFS))

formal:
	$(PYTHON) scripts/run_suite.py --jobs $(FORMAL_JOBS) --known /dev/null $(addprefix formal-,$(FORMAL_PROOFS))

formal-short:
	$(PYTHON) scripts/run_suite.py --jobs $(FORMAL_JOBS) --known /dev/null $(addprefix formal-,$(FORMAL_SHORT))

# a proof that runs past the time-out fails like any other undecided proof
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	cd dv/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f $(basename $*).sby \
	  -d $(abspath $(FORMAL_DIR))/$(subst .,_,$*) $(subst .,,$(suffix $*))

# gdr_out_order and gdr_pool_share take their sizes from the package, so their proofs read it
# with fewer queues and slots
FORMAL_SMALL_PKG := build/formal/gdr_pkg_small.sv

# proofs run in parallel may write the copy at once, so each writes its own temporary file
$(FORMAL_SMALL_PKG): rtl/gdr_pkg.sv
	@mkdir -p $(dir $@)
	tmp=$@.$$$$.tmp; \
	sed -e 's/NUM_QUEUES = 16;/NUM_QUEUES = 2;/' -e 's/QUEUE_W = 4;/QUEUE_W = 1;/' \
	  -e 's/RING_SLOTS = 32;/RING_SLOTS = 4;/' -e 's/ SLOT_W = 5;/ SLOT_W = 2;/' \
	  -e 's/OUT_SLOTS = 32;/OUT_SLOTS = 4;/' -e 's/OUT_SLOT_W = 5;/OUT_SLOT_W = 2;/' $< > $$tmp \
	  && test $$(diff $< $$tmp | grep -c '^>') -eq 6 && mv $$tmp $@

formal-out_order.small formal-pool_share.inline formal-pool_share.lookaside: $(FORMAL_SMALL_PKG)

# the same properties as concurrent assertions in Verilator, on random stimulus
FORMAL_SIM_BUILD ?= build/formal_sim
FORMAL_SIM_CYCLES ?= 200000

# name, top, parameters, sources
FORMAL_SIMS := \
  circ_shifter_l8:gdr_circ_shifter_prop:-GLANES=8,-GSTAGES=2:rtl/gdr_pkg.sv,rtl/gdr_circ_shifter.sv \
  circ_shifter_l96:gdr_circ_shifter_prop:-GLANES=96,-GSTAGES=3:rtl/gdr_pkg.sv,rtl/gdr_circ_shifter.sv \
  fifo_d3:gdr_fifo_prop:-GDEPTH=3:rtl/gdr_fifo.sv \
  fifo_d4_no_flush:gdr_fifo_prop:-GDEPTH=4,-GFLUSH=0:rtl/gdr_fifo.sv \
  ram_d5:gdr_ram_prop:-GDEPTH=5:rtl/gdr_ram_1r1w.sv,rtl/gdr_ram_1p.sv \
  crc24a_w8:gdr_crc_prop:-GCRC_W=24,-GPOLY=24\'h864CFB,-GDATA_W=8:rtl/gdr_crc.sv \
  crc24b_w256:gdr_crc_prop:-GCRC_W=24,-GPOLY=24\'h800063,-GDATA_W=256:rtl/gdr_crc.sv \
  crc16_w256:gdr_crc_prop:-GCRC_W=16,-GPOLY=16\'h1021,-GDATA_W=256:rtl/gdr_crc.sv \
  harq_alloc_p8:gdr_harq_alloc_prop:-GPAGE_COUNT=8:rtl/gdr_pkg.sv,rtl/gdr_harq_alloc.sv \
  pool_alloc_p8:gdr_pool_alloc_prop:-GPAGE_COUNT=8,-GPREFETCH=4:rtl/gdr_pkg.sv,rtl/gdr_pool_pkg.sv,rtl/gdr_ram_1r1w.sv,rtl/gdr_fifo.sv,rtl/gdr_pool_alloc.sv \
  out_order:gdr_out_order_prop::rtl/gdr_pkg.sv,rtl/gdr_ram_1r1w.sv,rtl/gdr_out_order.sv \
  pool_share_in:gdr_pool_share_prop:-GINLINE=1,-GPAGE_COUNT=128,-GSHARE_W=4,-GWRITE_W=6,-GBEATS_W=13,-GAMOUNT_W=3,-GPAYLOAD_W=8:rtl/gdr_pkg.sv,rtl/gdr_pool_pkg.sv,rtl/gdr_ram_1r1w.sv,rtl/gdr_pool_share.sv \
  pool_share_la:gdr_pool_share_prop:-GINLINE=0,-GPAGE_COUNT=128,-GSHARE_W=4,-GWRITE_W=6,-GBEATS_W=10,-GAMOUNT_W=3,-GPAYLOAD_W=8:rtl/gdr_pkg.sv,rtl/gdr_pool_pkg.sv,rtl/gdr_ram_1r1w.sv,rtl/gdr_pool_share.sv

formal_sim_field = $(subst $(comma), ,$(word $(2),$(subst :, ,$(filter $(1):%,$(FORMAL_SIMS)))))
comma := ,
FORMAL_SIM_TARGETS := $(foreach sim,$(FORMAL_SIMS),formal-sim-$(firstword $(subst :, ,$(sim))))

.PHONY: formal-sim $(FORMAL_SIM_TARGETS)

formal-sim: $(FORMAL_SIM_TARGETS)

$(FORMAL_SIM_TARGETS): formal-sim-%: dv/formal/gdr_prove_tb.cpp dv/formal/gdr_prove.svh dv/formal/waivers.vlt
	@mkdir -p $(FORMAL_SIM_BUILD)/$*
	$(VERILATOR) --cc --exe --build -j 2 -Wall --assert -Irtl -Idv/formal \
	  $(LINT_WAIVERS) dv/formal/waivers.vlt \
	  --top-module $(call formal_sim_field,$*,2) $(call formal_sim_field,$*,3) \
	  -CFLAGS "-O2 -DPROVE_HEADER='\"V$(call formal_sim_field,$*,2).h\"' \
	  -DPROVE_TOP=V$(call formal_sim_field,$*,2) -DPROVE_NAME='\"$*\"'" \
	  --Mdir $(FORMAL_SIM_BUILD)/$* -o Vprove \
	  $(call formal_sim_field,$*,4) dv/formal/$(call formal_sim_field,$*,2).sv \
	  $(abspath dv/formal/gdr_prove_tb.cpp)
	$(FORMAL_SIM_BUILD)/$*/Vprove +cycles=$(FORMAL_SIM_CYCLES) +seed=1
