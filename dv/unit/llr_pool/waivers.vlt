`verilator_config

// the packages serve every unit, so a single-unit build leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*gdr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*gdr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gdr_pool_pkg.sv"

// struct fields named queue are renamed in the generated C++, which is harmless here
lint_off -rule SYMRSVDWORD -file "*gdr_pkg.sv"

// the wrapper exposes one port set per build; each build leaves the other's ports unused
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/llr_pool/gdr_pool_tb.sv"
