# Strip block parameters before the mesh netlist is written

# Drop every parameter of the router and NI instances, which the flow maps to
# the hardened macros by name. OpenROAD reads no parameters on a macro
# instance, and the macros were built with the values of syn/pnr/config.mk.
set dump_file $::env(RESULTS_DIR)/blocks_dump.txt
foreach block {ynk_router ynk_tile_ni ynk_target_ni} {
  tee -q -o $dump_file dump t:$block
  set dump [open $dump_file r]
  set names {}
  foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+)} [read $dump]] {
    lappend names $name
  }
  close $dump
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$block
  }
}
