-Irtl/include
-Idv/unit
rtl/common/ynk_lbdr.v
rtl/common/ynk_fifo.v
rtl/common/ynk_ram_1r1w.v
rtl/xni/ynk_rr_pick.v
rtl/xni/ynk_xni_table.v
rtl/xni/ynk_xni_wdata.v
rtl/xni/ynk_xni_pack.v
rtl/xni/ynk_xni_grant.v
rtl/xni/ynk_target_ni.v
dv/bind/ynk_xni_chk.sv
dv/bind/ynk_xni_bind.sv
dv/unit/xni/tb_xni.sv
