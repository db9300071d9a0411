# Slow-corner timing of a synthesized netlist
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib* $lib_dir/fakeregfile_*.lib] {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Time data paths only, resets are not buffered before placement
set resets [get_ports -quiet *rst_n*]
if {[llength $resets]} {
  set_false_path -from $resets
}

# Count cells and flops
puts "cells [sta::network_leaf_instance_count]"
puts "flops [llength [all_registers -edge_triggered]]"

# Report register to register, then port paths
puts "== register to register"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -group_path_count 10 -format end
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -fields {fanout} -digits 1
puts "== input ports"
report_checks -path_delay max -from [all_inputs] -group_path_count 5 -format end
report_checks -path_delay max -from [all_inputs] -digits 1
puts "== output ports"
report_checks -path_delay max -to [all_outputs] -group_path_count 5 -format end
report_checks -path_delay max -to [all_outputs] -digits 1
puts "== summary"
report_worst_slack -max
report_tns
