# Block macros of the router

# Give every input unit and link transmitter the name of its macro and keep
# only the ports of that macro. The four mesh inputs share one macro and L and
# M share another, because the port identity is a pin. The frontend has already
# made one module per instance, so the renamed module carries the parameters
# that its macro run was built with, and the modules of the other instances
# drop out once nothing uses them. Instance and module are renamed apart, as
# rename leaves the cell. Yosys commands are called through yosys, because
# rename is also a Tcl command.
set input_kinds {mesh mesh mesh mesh lm lm}
for {set port 0} {$port < [llength $input_kinds]} {incr port} {
  set macro ynk_input_unit_[lindex $input_kinds $port]
  yosys chtype -set $macro "ynk_router/t:ynk_input_unit*.g_in?$port?.u_input"
}
for {set dir 0} {$dir < 4} {incr dir} {
  yosys chtype -set ynk_link_tx_macro "ynk_router/t:ynk_link_tx*.g_link?$dir?.u_tx"
}

yosys rename "ynk_input_unit\$ynk_router.g_in\[0\].u_input" ynk_input_unit_mesh
yosys rename "ynk_input_unit\$ynk_router.g_in\[4\].u_input" ynk_input_unit_lm
yosys rename "ynk_link_tx\$ynk_router.g_link\[0\].u_tx" ynk_link_tx_macro
yosys blackbox ynk_input_unit_mesh ynk_input_unit_lm ynk_link_tx_macro
