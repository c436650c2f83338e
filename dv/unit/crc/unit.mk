VERILATOR ?= verilator
CRC_BUILD ?= build/unit/crc
CRC_OPT ?= -O2
CRC_RTL := rtl/gdr_crc.sv dv/unit/crc/gdr_crc_tb.sv
CRC_TB := dv/unit/crc/tb.cpp

UNIT_TESTS += unit-crc

.PHONY: unit-crc
unit-crc: $(CRC_BUILD)/Vgdr_crc_tb
	$(CRC_BUILD)/Vgdr_crc_tb +verilator+rand+reset+2

$(CRC_BUILD)/Vgdr_crc_tb: $(CRC_RTL) $(CRC_TB) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 4 -Wall --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module gdr_crc_tb -CFLAGS "$(CRC_OPT)" --Mdir $(@D) -o Vgdr_crc_tb \
	  $(CRC_RTL) $(abspath $(CRC_TB))
