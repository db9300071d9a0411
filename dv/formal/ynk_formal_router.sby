[tasks]
bmc
ni_reset
kind induction
kind_yices induction
ni_kind induction ni_induction
ni_kind_yices induction ni_induction
inv
split

[options]
bmc: aigsmt none
bmc: mode bmc
ni_reset: aigsmt none
ni_reset: mode bmc
bmc: depth 9
ni_reset: depth 8
induction: mode prove
ni_induction: vcd_sim on
induction: depth 1
inv: aigsmt none
inv: mode bmc
inv: depth 8
split: mode cover
split: depth 10

[engines]
bmc: abc dc2; scorr; dc2; bmc3
ni_reset: abc dc2; scorr; dc2; bmc3
kind: smtbmc bitwuzla
kind_yices: smtbmc yices
ni_kind: smtbmc bitwuzla
ni_kind_yices: smtbmc yices
inv: abc dc2; scorr; dc2; bmc3
split: smtbmc bitwuzla

[script]
bmc: read_slang -I include -D FORMAL ynk_formal_pkg.sv ynk_formal_crc.v ynk_link_tx.v ynk_link_rx.v ynk_lbdr.v ynk_tree_route.v ynk_rr_arb.v ynk_fifo.v ynk_prio_rr.v ynk_route_compute.v ynk_own_export.v ynk_input_buffer.v ynk_input_route.v ynk_input_unit.v ynk_vc_sw_alloc.v ynk_crossbar.v ynk_output_unit.v ynk_router.v ynk_formal_router_grant.sv ynk_formal_router.sv --top ynk_formal_router
split: read_slang -I include -D FORMAL -D SPLIT_COVER ynk_formal_pkg.sv ynk_formal_crc.v ynk_link_tx.v ynk_link_rx.v ynk_lbdr.v ynk_tree_route.v ynk_rr_arb.v ynk_fifo.v ynk_prio_rr.v ynk_route_compute.v ynk_own_export.v ynk_input_buffer.v ynk_input_route.v ynk_input_unit.v ynk_vc_sw_alloc.v ynk_crossbar.v ynk_output_unit.v ynk_router.v ynk_formal_router_grant.sv ynk_formal_router.sv --top ynk_formal_router
ni_reset: read_slang -I include -D FORMAL -D NI_RESET ynk_formal_pkg.sv ynk_formal_crc.v ynk_link_tx.v ynk_link_rx.v ynk_lbdr.v ynk_tree_route.v ynk_rr_arb.v ynk_fifo.v ynk_prio_rr.v ynk_route_compute.v ynk_own_export.v ynk_input_buffer.v ynk_input_route.v ynk_input_unit.v ynk_vc_sw_alloc.v ynk_crossbar.v ynk_output_unit.v ynk_router.v ynk_formal_router_grant.sv ynk_formal_router.sv --top ynk_formal_router
kind: read_slang -I include -D FORMAL -D INDUCTION ynk_formal_pkg.sv ynk_formal_crc.v ynk_link_tx.v ynk_link_rx.v ynk_lbdr.v ynk_tree_route.v ynk_rr_arb.v ynk_fifo.v ynk_prio_rr.v ynk_route_compute.v ynk_own_export.v ynk_input_buffer.v ynk_input_route.v ynk_input_unit.v ynk_vc_sw_alloc.v ynk_crossbar.v ynk_output_unit.v ynk_router.v ynk_formal_router_grant.sv ynk_formal_route.sv ynk_formal_link_inv.sv ynk_formal_router.sv --top ynk_formal_router
kind_yices: read_slang -I include -D FORMAL -D INDUCTION ynk_formal_pkg.sv ynk_formal_crc.v ynk_link_tx.v ynk_link_rx.v ynk_lbdr.v ynk_tree_route.v ynk_rr_arb.v ynk_fifo.v ynk_prio_rr.v ynk_route_compute.v ynk_own_export.v ynk_input_buffer.v ynk_input_route.v ynk_input_unit.v ynk_vc_sw_alloc.v ynk_crossbar.v ynk_output_unit.v ynk_router.v ynk_formal_router_grant.sv ynk_formal_route.sv ynk_formal_link_inv.sv ynk_formal_router.sv --top ynk_formal_router
ni_induction: read_slang -I include -D FORMAL -D INDUCTION -D NI_RESET ynk_formal_pkg.sv ynk_formal_crc.v ynk_link_tx.v ynk_link_rx.v ynk_lbdr.v ynk_tree_route.v ynk_rr_arb.v ynk_fifo.v ynk_prio_rr.v ynk_route_compute.v ynk_own_export.v ynk_input_buffer.v ynk_input_route.v ynk_input_unit.v ynk_vc_sw_alloc.v ynk_crossbar.v ynk_output_unit.v ynk_router.v ynk_formal_router_grant.sv ynk_formal_route.sv ynk_formal_link_inv.sv ynk_formal_router.sv --top ynk_formal_router
inv: read_slang -I include -D FORMAL -D INDUCTION ynk_formal_pkg.sv ynk_formal_crc.v ynk_link_tx.v ynk_link_rx.v ynk_lbdr.v ynk_tree_route.v ynk_rr_arb.v ynk_fifo.v ynk_prio_rr.v ynk_route_compute.v ynk_own_export.v ynk_input_buffer.v ynk_input_route.v ynk_input_unit.v ynk_vc_sw_alloc.v ynk_crossbar.v ynk_output_unit.v ynk_router.v ynk_formal_router_grant.sv ynk_formal_route.sv ynk_formal_link_inv.sv ynk_formal_router.sv --top ynk_formal_router
prep -top ynk_formal_router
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
ynk_formal_route.sv
ynk_formal_link_inv.sv
ynk_formal_router.sv
