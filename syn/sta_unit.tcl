# openroad -exit syn/sta_unit.tcl after syn/synth_unit.tcl, with GDR_TOP and GDR_RUN as there
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set top $::env(GDR_TOP)
set out build/synth/[expr {[info exists ::env(GDR_RUN)] ? $::env(GDR_RUN) : $top}]

# standard cells first, so their picosecond units apply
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

# ideal clock, data pins only: the reset is not buffered before placement
create_clock -name clk -period 1876 [get_ports clk_i]
set_input_delay 0 -clock clk [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]

# Nets into macro pins leave abc unbuffered, so buffer every net as the flow does before
# placement. Without this an address register driving 192 macros shows tens of nanoseconds.
puts "unbuffered worst slack [format %.0f [worst_slack -max]]"
set_dont_touch [get_nets rst_ni]
repair_design -pre_placement

report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 -format summary \
  > $out/endpoints.txt
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} > $out/paths.txt
puts "worst slack [format %.0f [worst_slack -max]]"
