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

# The tile registers each NI reset once and drives the NI and its router port
# from that flop, so these two inputs carry a clock-to-output delay instead of
# the port budget.
set ni_resets [get_ports -quiet {l_ni_reset mp_ni_reset}]
if {[llength $ni_resets]} {
  set_input_delay -max 90 -clock clk $ni_resets
}

# The routing and link settings come from the configuration node's active
# registers in the same tile and change only at a commit, so they carry a
# clock-to-output delay too. link_present and the router coordinates are tied
# at the top level. A
# neighbour's exported bundle leaves its node register through one AND with
# that router's link-failure and NI-reset flops, which the extra 30 ps covers.
# The tile run times cfg_route and cfg_link as internal paths.
set quasi_static [get_ports -quiet {link_present* coord_* cfg_route* cfg_link*}]
if {[llength $quasi_static]} {
  set_input_delay -max 90 -clock clk $quasi_static
}
set neighbour_exports [get_ports -quiet {nbr_export*}]
if {[llength $neighbour_exports]} {
  set_input_delay -max 120 -clock clk $neighbour_exports
}
