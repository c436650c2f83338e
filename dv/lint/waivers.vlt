`verilator_config
// package constants are shared by every unit and the testbench; not every build uses each one
lint_off -rule UNUSEDPARAM -file "*/gdr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/gdr_bg_pkg.sv"
