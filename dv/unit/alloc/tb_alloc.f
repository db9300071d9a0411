// Class and port macros are sized constants passed to int arguments
-Wno-WIDTHEXPAND
-Irtl/include
-Idv/unit
-Idv/unit/alloc
rtl/common/ynk_rr_arb.v
rtl/router/ynk_prio_rr.v
rtl/router/ynk_vc_sw_alloc.v
dv/unit/alloc/tb_alloc.sv
