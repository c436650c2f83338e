# yosys -c dv/gatesim/flatten_cells.tcl from the repository root, with GDR_TOP,
# GDR_NETLIST, GDR_CELLS (combinational cell models without specify blocks or
# UDPs), GDR_SEQ_CELLS and GDR_OUT set.
# Verilator 5.052 decides module inlining with a count over every instance of
# a module for each of its instances, which is quadratic in the instances of
# one cell type and did not finish on the whole top. The combinational cells
# are flattened here instead, with no pass that rewrites logic, and the
# flip-flops stay instances of their behavioural models.
yosys read_verilog -lib $::env(GDR_SEQ_CELLS)
foreach file $::env(GDR_CELLS) {
  yosys read_verilog $file
}
yosys read_verilog $::env(GDR_NETLIST)
yosys hierarchy -top $::env(GDR_TOP)
yosys proc
yosys memory_collect
yosys flatten
yosys opt_clean
yosys write_verilog -noattr $::env(GDR_OUT)
