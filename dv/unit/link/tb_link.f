-Irtl/include
-Idv/unit
rtl/link/ynk_link_crc.v
rtl/link/ynk_link_tx.v
rtl/link/ynk_link_rx.v
dv/mesh/ynk_channel.sv
dv/unit/link/tb_link.sv
dv/bind/ynk_link_tx_chk.sv
dv/bind/ynk_link_rx_chk.sv
dv/bind/ynk_link_bind.sv
