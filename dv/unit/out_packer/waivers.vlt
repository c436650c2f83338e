`verilator_config

// the packages serve every unit, so a single-unit build leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*gdr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*gdr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gdr_bg_pkg.sv"

// struct fields named queue are renamed in the generated C++, which is harmless here
lint_off -rule SYMRSVDWORD -file "*gdr_pkg.sv"

// the wrapper serves both builds, so each build leaves some of its ports unused
lint_off -rule UNUSEDSIGNAL -file "*gdr_out_packer_tb.sv"
