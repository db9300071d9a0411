-Irtl/include
-Idv/unit
-f rtl/ynk_router.f
rtl/mesh/ynk_mesh_links.v
rtl/mesh/ynk_mesh.v
dv/mesh/ynk_channel.sv
dv/bind/ynk_link_tx_chk.sv
dv/bind/ynk_link_rx_chk.sv
dv/bind/ynk_link_bind.sv
dv/unit/mesh/tb_mesh.sv
