# Router with the split input unit against the unsplit one, run by make equiv
[gold]
tcl dv/equiv/ynk_router_read.tcl gold

[gate]
tcl dv/equiv/ynk_router_read.tcl gate

# Pair the registers that moved into the buffer and route modules
[match *.u_input]
gold-match /(buf_mem.*|pkt_ctrl_reg.*|st_[a-z]+_reg.*)/ u_buffer.\1
gold-match /(stay_.*|pop_[a-z]+_reg.*|popped_reg.*|g_lt_bundle\..*)/ u_route.\1
gold-match /g_[a-z]+_pick\.(pick_reg.*|u_pick\..*)/ \1

# Prove each input unit as one partition, from its matched registers
[partition *.u_input]
merge *

[strategy sat]
use sat
depth 1
