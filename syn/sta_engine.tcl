# sta syn/sta_engine.tcl, after syn/synth_engine.tcl, with the same GDR_LANES
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set out build/synth_engine
set lanes [expr {[info exists ::env(GDR_LANES)] ? $::env(GDR_LANES) : 96}]

foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
  read_liberty $lib
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}
read_verilog $out/gdr_ldpc_core_$lanes.v
link_design gdr_ldpc_core

create_clock -name clk -period 1876 [get_ports clk_i]
# data pins only: the reset is not buffered before placement
set data_inputs [lsearch -all -inline -not [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]

report_checks -path_delay max -group_path_count 8 -format end > $out/endpoints_$lanes.txt
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} > $out/paths_$lanes.txt
report_tns
report_wns
puts "worst slack [format %.0f [worst_slack -max]]"
exit
