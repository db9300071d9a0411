# Input unit macros of the router

# Give each port's input unit the name of its macro and keep only its ports.
# The instance and the module are renamed apart, as rename leaves the cell.
# The frontend has already made one module per instance, so the renamed
# module carries the parameters that its macro run was built with. Yosys
# commands are called through yosys, because rename is also a Tcl command.
set port_names {n e s w l m}
for {set port 0} {$port < [llength $port_names]} {incr port} {
  set macro ynk_input_unit_[lindex $port_names $port]
  yosys chtype -set $macro "ynk_router/t:ynk_input_unit*.g_in?$port?.u_input"
  yosys rename "ynk_input_unit\$ynk_router.g_in\[$port\].u_input" $macro
  yosys blackbox $macro
}
