# Network clock, 480 MHz
set clk_period 2083
set io_fraction 0.3

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports: maximum and minimum delays on every input and output
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * $io_fraction}] -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]
