# sta syn/sta_engine.tcl, after syn/synth_engine.tcl, with the same GDR_LANES
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set out build/synth_engine
set lanes [expr {[info exists ::env(GDR_LANES)] ? $::env(GDR_LANES) : 96}]

# standard cells first, so their picosecond units apply
foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
  read_liberty $lib
}
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_lef $platform/lef/$macro.lef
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

# abc leaves nets into macro pins unbuffered, so buffer every net as the flow does
# before placement, to see the same fanout delays as the whole top
puts "unbuffered worst slack [format %.0f [worst_slack -max]]"
set_dont_touch [get_nets rst_ni]
repair_design -pre_placement

report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 -format summary \
  > $out/endpoints_$lanes.txt
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} > $out/paths_$lanes.txt
report_tns
report_wns
puts "worst slack [format %.0f [worst_slack -max]]"
exit
