set clk_period 13.02
set io_fraction 0.3

create_clock -name clk -period $clk_period [get_ports clk]

set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * $io_fraction}] -clock clk $inputs
set_input_delay -min 0.2 -clock clk $inputs
set_output_delay -max [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]
set_output_delay -min 0.2 -clock clk [all_outputs]
