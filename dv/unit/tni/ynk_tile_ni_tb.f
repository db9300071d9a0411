-Irtl/include
-Idv/unit
rtl/common/ynk_lbdr.v
rtl/common/ynk_tree_route.v
rtl/common/ynk_rr_arb.v
rtl/common/ynk_onehot_index.v
rtl/common/ynk_fifo.v
rtl/common/ynk_ram_1r1w.v
rtl/tni/ynk_tni_axi.v
rtl/tni/ynk_tni_axi_intake.v
rtl/tni/ynk_tni_axi_split.v
rtl/tni/ynk_tni_axi_table.v
rtl/tni/ynk_tni_axi_wdata.v
rtl/tni/ynk_tni_axi_inject.v
rtl/tni/ynk_tni_axi_rsp.v
rtl/tni/ynk_tni_axi_rchan.v
rtl/tni/ynk_tni_regulator.v
rtl/tni/ynk_tni_inject.v
rtl/tni/ynk_tni_eject.v
rtl/tni/ynk_tni_stream_in.v
rtl/tni/ynk_tni_stream_out.v
rtl/tni/ynk_tni_stream_local.v
rtl/tni/ynk_tni_bcast.v
rtl/tni/ynk_tile_ni.v
dv/bind/ynk_tile_ni_chk.sv
dv/bind/ynk_tile_ni_bind.sv
dv/unit/tni/ynk_tile_ni_tb.sv
