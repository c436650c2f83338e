# insertion delay of the unit's own tree, read after clock-tree synthesis
source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
estimate_parasitics -placement
report_clock_latency -clocks core_clock -digits 1
