`verilator_config
// package constants are shared by every unit and the testbench; not every build uses each one
lint_off -rule UNUSEDPARAM -file "*/gdr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/gdr_bg_pkg.sv"
// reserved descriptor bits are ignored by definition
lint_off -rule UNUSEDSIGNAL -file "*/gdr_pkg.sv" -match "*'raw'*"
// 'queue' is the specification's field name; it clashes only with a C++ word in generated code
lint_off -rule SYMRSVDWORD -file "*/gdr_pkg.sv"
// the assertion macros sample the reset in their disable-iff term, which verilator counts as a
// synchronous use; the input stream's tready is the released reset itself by design
lint_off -rule SYNCASYNCNET
