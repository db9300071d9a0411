[tasks]
bmc

[options]
aigsmt none
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang -I include -D FORMAL ynk_formal_pkg.sv ynk_formal_crc.v ynk_link_tx.v ynk_link_rx.v ynk_lbdr.v ynk_tree_route.v ynk_rr_arb.v ynk_fifo.v ynk_prio_rr.v ynk_route_compute.v ynk_own_export.v ynk_input_buffer.v ynk_input_route.v ynk_input_unit.v ynk_vc_sw_alloc.v ynk_crossbar.v ynk_output_unit.v ynk_router.v ynk_formal_router_grant.sv ynk_formal_mesh.sv --top ynk_formal_mesh
prep -top ynk_formal_mesh
# Out-of-range reads of the VC buffers and of variable part-selects leave
# undefined bits that the AIGER writer rejects, so map those here and make
# every such bit free. Only $shiftx is lowered, because optimizing the whole
# design after a full techmap took most of the mesh preparation time.
flatten
memory_map -formal
opt -fast -keepdc
techmap t:$shiftx
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
include/ynk_defs.vh ../../rtl/include/ynk_defs.vh
ynk_formal_pkg.sv
ynk_formal_crc.v
../../rtl/link/ynk_link_tx.v
../../rtl/link/ynk_link_rx.v
../../rtl/common/ynk_lbdr.v
../../rtl/common/ynk_tree_route.v
../../rtl/common/ynk_rr_arb.v
../../rtl/common/ynk_fifo.v
../../rtl/router/ynk_prio_rr.v
../../rtl/router/ynk_route_compute.v
../../rtl/router/ynk_own_export.v
../../rtl/router/ynk_input_buffer.v
../../rtl/router/ynk_input_route.v
../../rtl/router/ynk_input_unit.v
../../rtl/router/ynk_vc_sw_alloc.v
../../rtl/router/ynk_crossbar.v
../../rtl/router/ynk_output_unit.v
../../rtl/router/ynk_router.v
ynk_formal_router_grant.sv
ynk_formal_mesh.sv
