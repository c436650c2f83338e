VERILATOR ?= verilator
OUT_PACKER_BUILD ?= build/unit/out_packer
OUT_PACKER_OPT ?= -O2
OUT_PACKER_RTL := rtl/gdr_pkg.sv rtl/gdr_ram_1r1w.sv rtl/gdr_fifo.sv rtl/gdr_crc.sv \
  rtl/gdr_out_order.sv rtl/gdr_out_slots.sv rtl/gdr_out_gather.sv rtl/gdr_out_deseg_ctrl.sv \
  rtl/gdr_out_deseg_carry.sv rtl/gdr_out_deseg_crc.sv rtl/gdr_out_deseg_beat.sv rtl/gdr_out_deseg.sv \
  rtl/gdr_out_cpl.sv rtl/gdr_out_packer.sv rtl/gdr_stream_egress.sv \
  dv/unit/out_packer/gdr_out_packer_tb.sv
OUT_PACKER_TB := dv/unit/out_packer/tb.cpp
OUT_PACKER_VLT := dv/unit/out_packer/waivers.vlt

# builds as LANES_INLINE
OUT_PACKER_BUILDS := 384_0 384_1 96_0
OUT_PACKER_BINS := $(foreach b,$(OUT_PACKER_BUILDS),$(OUT_PACKER_BUILD)/$(b)/Vgdr_out_packer_tb)

UNIT_TESTS += unit-out_packer

.PHONY: unit-out_packer
unit-out_packer: $(OUT_PACKER_BINS)
	@for bin in $(OUT_PACKER_BINS); do $$bin +verilator+rand+reset+2 || exit 1; done

$(OUT_PACKER_BUILD)/%/Vgdr_out_packer_tb: $(OUT_PACKER_RTL) $(OUT_PACKER_TB) $(OUT_PACKER_VLT) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(eval packer_params := $(subst _, ,$*))
	$(VERILATOR) --cc --exe --build -j 4 -Wall --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module gdr_out_packer_tb \
	  -GLANES=$(word 1,$(packer_params)) -GINLINE=$(word 2,$(packer_params)) \
	  -CFLAGS "$(OUT_PACKER_OPT) -DTB_LANES=$(word 1,$(packer_params)) -DTB_INLINE=$(word 2,$(packer_params))" \
	  --Mdir $(@D) -o Vgdr_out_packer_tb \
	  $(OUT_PACKER_VLT) $(OUT_PACKER_RTL) $(abspath $(OUT_PACKER_TB))
