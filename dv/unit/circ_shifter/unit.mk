VERILATOR ?= verilator
CIRC_SHIFTER_BUILD ?= build/unit/circ_shifter
CIRC_SHIFTER_OPT ?= -O2
CIRC_SHIFTER_RTL := rtl/gdr_pkg.sv rtl/gdr_circ_shifter.sv
CIRC_SHIFTER_TB := dv/unit/circ_shifter/tb.cpp
CIRC_SHIFTER_VLT := dv/unit/circ_shifter/waivers.vlt

# one build per LANES_WIDTH_STAGES
CIRC_SHIFTER_BUILDS := 384_8_2 96_8_3 384_1_1
CIRC_SHIFTER_BINS := $(foreach b,$(CIRC_SHIFTER_BUILDS),$(CIRC_SHIFTER_BUILD)/$(b)/Vgdr_circ_shifter)
circ_shifter_param = $(word $(1),$(subst _, ,$*))

UNIT_TESTS += unit-circ_shifter

.PHONY: unit-circ_shifter
unit-circ_shifter: $(CIRC_SHIFTER_BINS)
	@for bin in $(CIRC_SHIFTER_BINS); do $$bin || exit 1; done

$(CIRC_SHIFTER_BUILD)/%/Vgdr_circ_shifter: $(CIRC_SHIFTER_RTL) $(CIRC_SHIFTER_TB) $(CIRC_SHIFTER_VLT) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 4 -Wall --assert -Irtl --top-module gdr_circ_shifter \
	  -GLANES=$(call circ_shifter_param,1) -GWIDTH=$(call circ_shifter_param,2) \
	  -GSTAGES=$(call circ_shifter_param,3) \
	  -CFLAGS "$(CIRC_SHIFTER_OPT) -DTB_LANES=$(call circ_shifter_param,1) \
	  -DTB_WIDTH=$(call circ_shifter_param,2) -DTB_STAGES=$(call circ_shifter_param,3)" \
	  --Mdir $(@D) -o Vgdr_circ_shifter \
	  $(CIRC_SHIFTER_VLT) $(CIRC_SHIFTER_RTL) $(abspath $(CIRC_SHIFTER_TB))
