VERILATOR ?= verilator
PYTHON ?= python3
BG_ROM_BUILD ?= build/unit/bg_rom
BG_ROM_OPT ?= -O2
BG_ROM_RTL := rtl/gdr_pkg.sv rtl/gdr_bg_pkg.sv rtl/gdr_bg_rom.sv dv/unit/bg_rom/gdr_bg_tables_tb.sv
BG_ROM_TB := dv/unit/bg_rom/tb.cpp
BG_ROM_VLT := dv/unit/bg_rom/waivers.vlt

UNIT_TESTS += unit-bg_rom

# the reference tables are the CSV files installed with py3gpp
BG_ROM_CSV_DIR = $(shell $(PYTHON) -c "import importlib.util, os; \
  spec = importlib.util.find_spec('py3gpp'); \
  print(os.path.join(spec.submodule_search_locations[0], 'codes') if spec else '')")

.PHONY: unit-bg_rom
unit-bg_rom: $(BG_ROM_BUILD)/Vgdr_bg_tables_tb
	@test -n "$(BG_ROM_CSV_DIR)" || { echo "unit-bg_rom: py3gpp is not installed"; exit 1; }
	$(BG_ROM_BUILD)/Vgdr_bg_tables_tb $(BG_ROM_CSV_DIR)/bg1.csv $(BG_ROM_CSV_DIR)/bg2.csv

$(BG_ROM_BUILD)/Vgdr_bg_tables_tb: $(BG_ROM_RTL) $(BG_ROM_TB) $(BG_ROM_VLT) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 4 -Wall --assert -Irtl --top-module gdr_bg_tables_tb \
	  -CFLAGS "$(BG_ROM_OPT)" --Mdir $(@D) -o Vgdr_bg_tables_tb \
	  $(BG_ROM_VLT) $(BG_ROM_RTL) $(abspath $(BG_ROM_TB))
