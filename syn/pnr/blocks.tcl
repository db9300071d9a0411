# Strip block parameters before the mesh netlist is written

# Drop the parameters of the router and NI instances, which the flow maps to
# the hardened macros by name. OpenROAD reads no parameters on a macro
# instance, and the macros were built with the values of syn/pnr/config.mk.
foreach parameter {MESH_X MESH_Y FLIT_WIDTH DATA_WIDTH ADDR_WIDTH AXI_ID_WIDTH VC_DEPTH
  RETRY_DEPTH HAS_M TNI_ENTRIES XNI_ENTRIES CTRL_INDEX} {
  setparam -unset $parameter t:ynk_router t:ynk_tile_ni t:ynk_target_ni
}
