# Power grid of the 2x2 mesh

# Connect supplies
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Build the standard cell grid up to M7
# The router macro is built with the platform's grid for blocks that hold
# macros, so its own straps and pins reach M6, and the mesh crosses it on M7.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M6 M7} -widths {0.544 0.544} -spacings {0.096 0.096} \
  -core_offset {0.504}

add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {8.64} \
  -offset {2.016} -extend_to_core_ring

add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# Strap the macros
# The halo keeps the straps off the macro pins.
set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
define_pdn_grid -macro -cells {ynk_router} -halo "$halo_x $halo_y $halo_x $halo_y" \
  -voltage_domains {CORE} -name {RouterGrid}
add_pdn_connect -grid {RouterGrid} -layers {M6 M7}

define_pdn_grid -macro -cells {ynk_tile_ni ynk_target_ni} -halo "$halo_x $halo_y $halo_x $halo_y" \
  -voltage_domains {CORE} -name {InterfaceGrid}
add_pdn_connect -grid {InterfaceGrid} -layers {M5 M6}
