# Network clock, 480 MHz
set clk_period 2083
set io_fraction 0.3

create_clock -name clk -period $clk_period [get_ports clk]

# Neighbour clock
# Every port is launched or captured by a flop of the neighbouring block,
# which sits behind a clock tree of its own. The port delays are therefore
# given against a virtual clock whose source latency is that tree's insertion
# delay, so after clock tree synthesis the minimum delays leave only the real
# hold margin. Before the tree exists clk carries the same figure as ideal
# latency, which keeps the 30% budget of the maximum delays. The propagated
# clock replaces that ideal latency, while the source latency of the virtual
# clock stays. Without a figure the neighbour is credited no tree.
set clk_insertion 0
if {[info exists ::env(YNK_CLK_INSERTION)]} {
  set clk_insertion $::env(YNK_CLK_INSERTION)
}
create_clock -name clk_nbr -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks clk_nbr]
set_clock_latency $clk_insertion [get_clocks clk]
set_clock_uncertainty 50 [get_clocks {clk clk_nbr}]

# Ports: maximum and minimum delays on every input and output
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * $io_fraction}] -clock clk_nbr $data_inputs
set_input_delay -min 20 -clock clk_nbr $data_inputs
set_output_delay -max [expr {$clk_period * $io_fraction}] -clock clk_nbr [all_outputs]
set_output_delay -min 20 -clock clk_nbr [all_outputs]

# l_ni_reset leaves ni_reset_reg of ynk_tile, and mp_ni_reset leaves
# mp_ni_reset_reg of ynk_noc_top, a copy of the controller reset register
# beside the router that also takes drain exclude. Both inputs carry a
# clock-to-output delay instead of the port budget.
set ni_resets [get_ports -quiet {l_ni_reset mp_ni_reset}]
if {[llength $ni_resets]} {
  set_input_delay -max 90 -clock clk_nbr $ni_resets
}

# Ports that leave a flop of the NI, the router or a configuration node with
# no logic behind it carry that flop's clock-to-output delay plus wire, at most
# 120 ps, instead of the port budget. The flop at the far end of each group:
#   s_l_valid, s_l_flit, s_l_req    out_valid_reg, out_payload_reg, out_ctrl_reg
#                                   and out_req_reg of ynk_tni_inject
#   s_l_credit                      credit_reg of ynk_tni_eject
#   s_mp_valid, s_mp_flit, s_mp_req m_valid, m_flit and m_req of ynk_xni_pack
#   s_mp_credit                     m_rtr_credit of ynk_target_ni
#   cfg_drain_exclude               drain_exclude_reg of ynk_cfg_node
#   s_rtr_valid, s_rtr_flit         l_valid_reg and l_flit_reg of ynk_router, or
#                                   mp_valid_reg and mp_flit_reg
#   s_rtr_credit                    l_credit_reg or mp_credit_reg of ynk_router
#   drain_exclude                   drain_exclude_reg of ynk_cfg_node, or
#                                   ni_exclude_reg of ynk_noc_top
set flop_driven [get_ports -quiet {
  s_l_valid s_l_flit* s_l_req* s_l_credit*
  s_mp_valid s_mp_flit* s_mp_req* s_mp_credit*
  cfg_drain_exclude
  s_rtr_valid s_rtr_flit* s_rtr_credit*
  drain_exclude
}]
if {[llength $flop_driven]} {
  set_input_delay -max 120 -clock clk_nbr $flop_driven
}

# The routing and link settings come from the configuration node's active
# registers in the same tile and change only at a commit, so they carry a
# clock-to-output delay too. link_present and the router coordinates are tied
# at the top level, and the router ties the port identity of each input unit
# macro (in_port). A
# neighbour's exported bundle leaves its node register through one AND with
# that router's link-failure and NI-reset flops, which the extra 30 ps covers.
# The tile run times cfg_route and cfg_link as internal paths.
set quasi_static [get_ports -quiet {link_present* coord_* cfg_route* cfg_link* in_port*}]
if {[llength $quasi_static]} {
  set_input_delay -max 90 -clock clk_nbr $quasi_static
}
set neighbour_exports [get_ports -quiet {nbr_export*}]
if {[llength $neighbour_exports]} {
  set_input_delay -max 120 -clock clk_nbr $neighbour_exports
}

# An input unit's link_failed leaves failed_reg of the link transmitter and
# of the link receiver through one OR in the router, so it carries the
# flop-driven delay. The router's own link_failed is an output.
foreach port [get_ports -quiet link_failed*] {
  if {[get_property $port direction] eq "input"} {
    set_input_delay -max 120 -clock clk_nbr $port
  }
}

# The router wires the flit and request of an L or M input unit straight from
# the NI's output registers, and its valid through one AND with the NI reset
# flop, which also drives close. These inputs therefore carry the flop-driven
# delays of the router's own L and M ports.
if {[info exists ::env(YNK_NI_FED_INPUTS)] && $::env(YNK_NI_FED_INPUTS)} {
  set_input_delay -max 120 -clock clk_nbr [get_ports {s_flit* s_req* s_valid}]
  set_input_delay -max 90 -clock clk_nbr [get_ports close]
}
