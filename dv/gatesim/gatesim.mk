GATESIM_BUILD ?= build/gatesim
GATESIM_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

# the platform's RVT models, with flip-flops from gdr_seq_cells.v
GATESIM_CELLS = $(foreach file,$(wildcard $(GATESIM_CELL_DIR)/*RVT*.v),$(if $(findstring _SEQ_,$(file)),,$(file))) \
  $(GATESIM_CELL_DIR)/empty.v dv/gatesim/gdr_seq_cells.v
GATESIM_JOBS ?= 2
GATESIM_OPT ?= -O0

GATESIM_UNITS := circ_shifter crc out_packer

GATESIM_TOP_circ_shifter := gdr_circ_shifter
GATESIM_PARAMS_circ_shifter := LANES=96 WIDTH=8 STAGES=3
GATESIM_FILES_circ_shifter := rtl/gdr_circ_shifter.sv
GATESIM_TB_circ_shifter := dv/unit/circ_shifter/tb.cpp
GATESIM_DEFINES_circ_shifter := -DTB_LANES=96 -DTB_WIDTH=8 -DTB_STAGES=3

GATESIM_TOP_crc := gdr_crc_tb
GATESIM_PARAMS_crc :=
GATESIM_FILES_crc := dv/unit/crc/gdr_crc_tb.sv
GATESIM_TB_crc := dv/unit/crc/tb.cpp
GATESIM_DEFINES_crc :=

GATESIM_TOP_out_packer := gdr_out_packer_tb
GATESIM_PARAMS_out_packer := LANES=96 INLINE=0
GATESIM_FILES_out_packer := dv/unit/out_packer/gdr_out_packer_tb.sv
GATESIM_TB_out_packer := dv/unit/out_packer/tb.cpp
GATESIM_DEFINES_out_packer := -DTB_LANES=96 -DTB_INLINE=0

.PHONY: gatesim $(addprefix gatesim-,$(GATESIM_UNITS))

gatesim: $(addprefix gatesim-,$(GATESIM_UNITS))

$(GATESIM_CELL_DIR)/empty.v:
	@echo "FLOW_HOME does not hold the ASAP7 cell models"
	@exit 1

# netlist, its Verilator build with the unit's own testbench, and the run
define GATESIM_UNIT
$(GATESIM_BUILD)/$(1)/netlist.v: $(wildcard rtl/*.sv rtl/*.svh) $(GATESIM_FILES_$(1)) \
    dv/gatesim/synth_gate.tcl
	@mkdir -p $$(@D)
	GDR_TOP=$(GATESIM_TOP_$(1)) GDR_PARAMS="$(GATESIM_PARAMS_$(1))" GDR_FILES="$(GATESIM_FILES_$(1))" \
	  GDR_OUT=$$(@D) $$(YOSYS) -q -l $$(@D)/yosys.log -c dv/gatesim/synth_gate.tcl
	cp $$(@D)/$(GATESIM_TOP_$(1)).v $$@

$(GATESIM_BUILD)/$(1)/V$(GATESIM_TOP_$(1)): $(GATESIM_BUILD)/$(1)/netlist.v $(GATESIM_CELLS) \
    dv/gatesim/gdr_fakeregfile.v $(GATESIM_TB_$(1))
	$$(VERILATOR) --cc --exe --build -j $(GATESIM_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --top-module $(GATESIM_TOP_$(1)) \
	  -CFLAGS "$(GATESIM_OPT) $(GATESIM_DEFINES_$(1))" --Mdir $(GATESIM_BUILD)/$(1)/obj \
	  -o ../V$(GATESIM_TOP_$(1)) $$< $(GATESIM_CELLS) dv/gatesim/gdr_fakeregfile.v \
	  $(abspath $(GATESIM_TB_$(1))) > $(GATESIM_BUILD)/$(1)/verilator.log

gatesim-$(1): $(GATESIM_BUILD)/$(1)/V$(GATESIM_TOP_$(1))
	@awk '$$$$3 == "cells" { print "gatesim-$(1): " $$$$1 " cells"; exit }' $(GATESIM_BUILD)/$(1)/stat.txt
	$(GATESIM_BUILD)/$(1)/V$(GATESIM_TOP_$(1)) +verilator+rand+reset+2
endef
$(foreach unit,$(GATESIM_UNITS),$(eval $(call GATESIM_UNIT,$(unit))))

# the CRC netlist with its first XOR2 cell turned into an XNOR2 must fail its
# unit test, which shows that the cell models and the testbench are in play
GATESIM_FAULT := $(GATESIM_BUILD)/crc_fault

.PHONY: gatesim-fault
gatesim-fault: $(GATESIM_BUILD)/crc/netlist.v $(GATESIM_CELLS)
	@mkdir -p $(GATESIM_FAULT)
	sed '0,/^  XOR2x2_ASAP7_75t_R /s//  XNOR2x2_ASAP7_75t_R /' $< > $(GATESIM_FAULT)/netlist.v
	@! cmp -s $< $(GATESIM_FAULT)/netlist.v || { echo "no XOR2 cell to change"; exit 1; }
	$(VERILATOR) --cc --exe --build -j $(GATESIM_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --top-module $(GATESIM_TOP_crc) -CFLAGS $(GATESIM_OPT) \
	  --Mdir $(GATESIM_FAULT)/obj -o ../V$(GATESIM_TOP_crc) $(GATESIM_FAULT)/netlist.v \
	  $(GATESIM_CELLS) $(abspath $(GATESIM_TB_crc)) > $(GATESIM_FAULT)/verilator.log
	@if $(GATESIM_FAULT)/V$(GATESIM_TOP_crc) +verilator+rand+reset+2 > $(GATESIM_FAULT)/run.log; then \
	  echo "gatesim-fault: the changed netlist passed its unit test"; exit 1; \
	else \
	  tail -1 $(GATESIM_FAULT)/run.log; echo "gatesim-fault: the changed netlist fails, as it must"; \
	fi

# whole tops at their fewest lanes; RAM wrapper arrays stay behavioural
GATESIM_TOP_LANES ?= 2
GATESIM_TOP_HARQ_BYTES ?= 4096
GATESIM_TOP_TEST ?= retx_qm_e
GATESIM_TOP_DIR := $(GATESIM_BUILD)/top_la
GATESIM_ICARUS_CELLS = $(wildcard $(GATESIM_CELL_DIR)/*RVT*.v) $(GATESIM_CELL_DIR)/empty.v
GATESIM_TOP_PARAMS_la := LANES=$(GATESIM_TOP_LANES)
GATESIM_TOP_PARAMS_in := LANES=$(GATESIM_TOP_LANES) HARQ_BYTES=$(GATESIM_TOP_HARQ_BYTES)

.PHONY: gatesim-top gatesim-top-la-xcheck gatesim-top-la-test gatesim-top-in-xcheck

gatesim-top: gatesim-top-la-xcheck gatesim-cells gatesim-top-la-test gatesim-top-in-xcheck

define GATESIM_TOP
$(GATESIM_BUILD)/top_$(1)/netlist.v: $(wildcard rtl/*.sv rtl/*.svh) $(FILELIST_$(1)) dv/gatesim/synth_top.tcl
	@mkdir -p $$(@D)
	@start=$$$$(date +%s); \
	  GDR_TOP=$(TOP_$(1)) GDR_PARAMS="$(GATESIM_TOP_PARAMS_$(1))" GDR_FILELIST=$(FILELIST_$(1)) \
	  GDR_OUT=$$(@D) $$(YOSYS) -q -l $$(@D)/yosys.log -c dv/gatesim/synth_top.tcl || exit 1; \
	  echo "gatesim-top: synthesis of $(TOP_$(1)), $(GATESIM_TOP_PARAMS_$(1)), took $$$$(( $$$$(date +%s) - start )) s"
	@awk '$$$$3 == "cells" { print "gatesim-top: " $$$$1 " cells"; exit }' $$(@D)/stat.txt
	@grep -h '\$$$$mem_v2' $$(@D)/stat.txt | head -1
	cp $$(@D)/$(TOP_$(1)).v $$@

# reset from X in Icarus with the platform's own models, flip-flops included
$(GATESIM_BUILD)/top_$(1)/xcheck.vvp: $(GATESIM_BUILD)/top_$(1)/netlist.v \
    dv/gatesim/$(TOP_$(1))_xcheck.sv $(GATESIM_ICARUS_CELLS)
	iverilog -g2012 -o $$@ -s $(TOP_$(1))_xcheck \
	  $(addprefix -P $(TOP_$(1))_xcheck.,$(GATESIM_TOP_PARAMS_$(1))) \
	  dv/gatesim/$(TOP_$(1))_xcheck.sv $$< $(GATESIM_ICARUS_CELLS) \
	  > $(GATESIM_BUILD)/top_$(1)/iverilog.log 2>&1 \
	  || { tail -20 $(GATESIM_BUILD)/top_$(1)/iverilog.log; exit 1; }

gatesim-top-$(1)-xcheck: $(GATESIM_BUILD)/top_$(1)/xcheck.vvp
	@vvp -n $$< > $(GATESIM_BUILD)/top_$(1)/xcheck.log; status=$$$$?; \
	  cat $(GATESIM_BUILD)/top_$(1)/xcheck.log; \
	  test $$$$status -eq 0 && grep -q '^$(TOP_$(1))_xcheck: pass' $(GATESIM_BUILD)/top_$(1)/xcheck.log
endef
$(foreach variant,la in,$(eval $(call GATESIM_TOP,$(variant))))

# every cell instance written as assigns and processes (dv/gatesim/inline_cells.py),
# so Verilator reads one module without cell instances
GATESIM_MODEL_CELLS = $(foreach file,$(wildcard $(GATESIM_CELL_DIR)/*RVT*.v),$(if $(findstring _SEQ_,$(file)),,$(file)))

$(GATESIM_BUILD)/%/netlist_inline.v: $(GATESIM_BUILD)/%/netlist.v dv/gatesim/inline_cells.py \
    $(GATESIM_MODEL_CELLS)
	@start=$$(date +%s); \
	  $(PYTHON) dv/gatesim/inline_cells.py $< $@ $(GATESIM_MODEL_CELLS) || exit 1; \
	  echo "gatesim: cells of $< written inline in $$(( $$(date +%s) - start )) s"

# every model against its expression in Icarus, over all input combinations
.PHONY: gatesim-cells
gatesim-cells: dv/gatesim/inline_cells.py $(GATESIM_MODEL_CELLS)
	@mkdir -p $(GATESIM_BUILD)/cells
	$(PYTHON) dv/gatesim/inline_cells.py --bench $(GATESIM_BUILD)/cells/bench.v $(GATESIM_MODEL_CELLS)
	iverilog -g2012 -o $(GATESIM_BUILD)/cells/bench.vvp -s gdr_cell_check \
	  $(GATESIM_BUILD)/cells/bench.v $(GATESIM_MODEL_CELLS)
	@vvp -n $(GATESIM_BUILD)/cells/bench.vvp > $(GATESIM_BUILD)/cells/bench.log; \
	  grep '^gdr_cell_check: [0-9]' $(GATESIM_BUILD)/cells/bench.log; \
	  grep -q '^gdr_cell_check: pass' $(GATESIM_BUILD)/cells/bench.log

# the CRC netlist, written inline the same way, under the CRC unit test
.PHONY: gatesim-crc-flat
$(GATESIM_BUILD)/crc/flat/V$(GATESIM_TOP_crc): $(GATESIM_BUILD)/crc/netlist_inline.v $(GATESIM_TB_crc)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j $(GATESIM_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module $(GATESIM_TOP_crc) -CFLAGS $(GATESIM_OPT) --Mdir $(@D)/obj -o ../$(@F) \
	  $< $(abspath $(GATESIM_TB_crc)) > $(@D)/verilator.log

gatesim-crc-flat: $(GATESIM_BUILD)/crc/flat/V$(GATESIM_TOP_crc)
	$< +verilator+rand+reset+2

# the harness built from the netlist, with a wrapper that reads no internal net;
# the C++ is compiled once Verilator has exited, so the two never hold memory together
# and one .cpp file per compiler keeps each compiler small
GATESIM_HARNESS_CFLAGS = $(GATESIM_OPT) -std=c++17 -I$(abspath $(HARNESS_DIR)) -I$(abspath dv/model) \
  -I$(abspath sw) -DGDR_LANES=$(GATESIM_TOP_LANES)

$(GATESIM_TOP_DIR)/gdr_harness: $(GATESIM_TOP_DIR)/netlist_inline.v \
    $(HARNESS_SRCS) dv/gatesim/gdr_dut_la_gate.cpp $(HARNESS_HDRS) $(HARNESS_MODEL_SRCS)
	@start=$$(date +%s); \
	  $(VERILATOR) --cc --exe -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	  --stats --output-groups 0 --top-module gdr_top_la -CFLAGS "$(GATESIM_HARNESS_CFLAGS)" \
	  -LDFLAGS -pthread --Mdir $(GATESIM_TOP_DIR)/obj -o ../gdr_harness $< \
	  $(abspath $(HARNESS_SRCS) dv/gatesim/gdr_dut_la_gate.cpp $(HARNESS_MODEL_SRCS)) \
	  > $(GATESIM_TOP_DIR)/verilator.log 2>&1 || { tail -5 $(GATESIM_TOP_DIR)/verilator.log; exit 1; }; \
	  echo "gatesim-top: Verilator took $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); \
	  $(MAKE) -C $(GATESIM_TOP_DIR)/obj -f Vgdr_top_la.mk -j $(GATESIM_JOBS) \
	  OPT_FAST=$(GATESIM_OPT) OPT_SLOW=$(GATESIM_OPT) > $(GATESIM_TOP_DIR)/compile.log 2>&1 \
	  || { tail -5 $(GATESIM_TOP_DIR)/compile.log; exit 1; }; \
	  echo "gatesim-top: C++ build of the netlist took $$(( $$(date +%s) - start )) s"

gatesim-top-la-test: $(GATESIM_TOP_DIR)/gdr_harness
	$(GATESIM_TOP_DIR)/gdr_harness --test $(GATESIM_TOP_TEST) --seed 1 +verilator+rand+reset+2
