# Port hold of a placed design after clock tree synthesis
foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_$::env(HOLD_LIBS)_nldm_*.lib*] {
  read_liberty $lib
}
read_db $::env(HOLD_ODB)
read_sdc $::env(HOLD_SDC)

# Propagate the tree before estimating, so its nets get parasitics
set_propagated_clock [get_clocks clk]
source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl
estimate_parasitics -placement

# Print the insertion delay of the tree and the worst input hold path
report_clock_latency -clock clk
report_checks -path_delay min -from [all_inputs -no_clocks] -to [all_registers] -digits 1
puts "hold_endpoints [sta::endpoint_violation_count min]"
