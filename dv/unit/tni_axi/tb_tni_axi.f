-Irtl/include
-Idv/unit
-Idv/unit/tni_axi
rtl/common/ynk_fifo.v
rtl/common/ynk_rr_arb.v
rtl/common/ynk_onehot_index.v
rtl/common/ynk_lbdr.v
rtl/common/ynk_ram_1r1w.v
rtl/tni/ynk_tni_regulator.v
rtl/tni/ynk_tni_axi_intake.v
rtl/tni/ynk_tni_axi_split.v
rtl/tni/ynk_tni_axi_table.v
rtl/tni/ynk_tni_axi_wdata.v
rtl/tni/ynk_tni_axi_inject.v
rtl/tni/ynk_tni_axi_rsp.v
rtl/tni/ynk_tni_axi_rchan.v
rtl/tni/ynk_tni_axi.v
dv/bind/ynk_tni_axi_chk.sv
dv/bind/ynk_tni_axi_bind.sv
dv/unit/tni_axi/tb_tni_axi.sv
