# Router read for the input unit equivalence run
yosys -import
set side [lindex $argv 0]
set gold_unit $::env(EQUIV_GOLD_UNIT)

# Take the shipped file list, with the reference input unit on the gold side
set files {}
set list [open rtl/ynk_router.f r]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "-*" $line]} {
    continue
  }
  if {$side eq "gold" && $line eq "rtl/router/ynk_input_unit.v"} {
    set line $gold_unit
  }
  lappend files $line
}
close $list

set params {}
foreach assignment $::env(EQUIV_PARAMS) {
  lappend params -G $assignment
}

# Read and elaborate
read_slang --std 1364-2005 --keep-hierarchy -I rtl/include {*}$files --top ynk_router {*}$params
hierarchy -check -top ynk_router
procs

# Keep the router's own hierarchy and flatten the parts of every input unit
# The split moved registers between modules, so each input unit is compared
# as one piece. Flattened as one module, the reduced router did not get
# through the partition step of eqy in 14 minutes.
setattr -mod -set keep_hierarchy 1
foreach part {ynk_input_buffer ynk_input_route ynk_route_compute ynk_lbdr ynk_tree_route ynk_prio_rr ynk_rr_arb} {
  setattr -mod -unset keep_hierarchy $part*
}
flatten
hierarchy -top ynk_router

# Leave out the modules that both sides read from the same files
blackbox * ynk_router %d ynk_input_unit* %d
memory_map
opt_clean
