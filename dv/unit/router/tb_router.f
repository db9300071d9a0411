// Class and port macros are sized constants passed to int arguments
-Wno-WIDTHEXPAND
-Irtl/include
-Idv/unit
-Idv/unit/router
rtl/common/ynk_lbdr.v
rtl/common/ynk_tree_route.v
rtl/common/ynk_rr_arb.v
rtl/link/ynk_link_crc.v
rtl/link/ynk_link_tx.v
rtl/link/ynk_link_rx.v
rtl/router/ynk_prio_rr.v
rtl/router/ynk_route_compute.v
rtl/router/ynk_own_export.v
rtl/router/ynk_input_buffer.v
rtl/router/ynk_input_route.v
rtl/router/ynk_input_unit.v
rtl/router/ynk_vc_sw_alloc.v
rtl/router/ynk_output_unit.v
rtl/router/ynk_crossbar.v
rtl/router/ynk_router.v
dv/unit/router/tb_router.sv
dv/bind/ynk_router_chk.sv
dv/bind/ynk_router_input_chk.sv
dv/bind/ynk_router_output_chk.sv
dv/bind/ynk_router_bind.sv
