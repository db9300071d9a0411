[tasks]
bmc

[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang -I include -D FORMAL ynk_link_crc.v ynk_link_tx.v ynk_link_rx.v ynk_formal_link.sv --top ynk_formal_link
prep -top ynk_formal_link

[files]
include/ynk_defs.vh ../../rtl/include/ynk_defs.vh
link/ynk_link_crc_table.vh ../../rtl/link/ynk_link_crc_table.vh
ynk_link_crc.v ../../rtl/link/ynk_link_crc.v
ynk_link_tx.v ../../rtl/link/ynk_link_tx.v
ynk_link_rx.v ../../rtl/link/ynk_link_rx.v
ynk_formal_link.sv
