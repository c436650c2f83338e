`verilator_config

// the package serves every unit, so a single-unit build leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*gdr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*gdr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gdr_sched_pkg.sv"

// struct fields named queue are renamed in the generated C++, which is harmless here
lint_off -rule SYMRSVDWORD -file "*gdr_pkg.sv"

// quota counts and parked-chain state read by the testbench
public_flat_rd -module "gdr_harq_alloc" -var "used_q"
public_flat_rd -module "gdr_harq_chain" -var "slot_valid_q"
