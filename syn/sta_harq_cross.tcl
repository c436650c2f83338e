# openroad -exit syn/sta_harq_cross.tcl after make synth-unit-gdr_harq_la_synth
# worst paths between the HARQ manager and its card-memory back end, timed as sta_unit.tcl does
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set top gdr_harq_la_synth
set out build/synth/$top

foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
  read_liberty $lib
}
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro {fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_lef $platform/lef/$macro.lef
  read_liberty $lib_dir/$macro.lib
}
read_verilog $out/$top.v
link_design $top

create_clock -name clk -period 1876 [get_ports clk_i]
set_input_delay 0 -clock clk [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
set_dont_touch [get_nets rst_ni]
repair_design -pre_placement

# flip-flops and macros keep their instance path, so these are the state of each unit
set manager [get_cells {u_harq_mgr.*}]
set back_end [get_cells {u_harq_axi.*}]
puts "manager to back end"
report_checks -path_delay max -from $manager -to $back_end -group_path_count 5 \
  -endpoint_path_count 1 -format summary
puts "back end to manager"
report_checks -path_delay max -from $back_end -to $manager -group_path_count 5 \
  -endpoint_path_count 1 -format summary
