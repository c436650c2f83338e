set clock_port clk_i
set period 1876

# external paths take a fifth of the cycle at most and a twentieth at least
set io_max [expr {$period * 0.20}]
set io_min [expr {$period * 0.05}]

create_clock -name core_clock -period $period [get_ports $clock_port]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
