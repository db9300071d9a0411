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

# Split paths into register and port groups
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2reg -from [all_inputs] -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name in2out -from [all_inputs] -to [all_outputs]

# Report the worst endpoints of each group, then the worst path in full
puts "== endpoints"
report_checks -path_delay max -group_path_count 8 -format end
puts "== paths"
report_checks -path_delay max -fields {fanout} -digits 1
puts "== summary"
report_worst_slack -max
report_tns
