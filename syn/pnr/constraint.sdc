set clock_port clk_i
set period 1876

# external paths take a fifth of the cycle at most and a twentieth at least
set io_max [expr {$period * 0.20}]
set io_min [expr {$period * 0.05}]

create_clock -name core_clock -period $period [get_ports $clock_port]

# The ports are timed against a virtual clock that reaches the neighbouring
# units with the insertion delay of this unit's own tree (GDR_IO_LATENCY, ps),
# because in the chip both ends of a port path hang off one balanced tree.
create_clock -name io_clock -period $period
set_clock_latency -source $::env(GDR_IO_LATENCY) [get_clocks io_clock]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock io_clock $inputs
set_input_delay -min $io_min -clock io_clock $inputs
set_output_delay -max $io_max -clock io_clock [all_outputs]
set_output_delay -min $io_min -clock io_clock [all_outputs]
