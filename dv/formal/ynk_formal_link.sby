[tasks]
bmc
failure
progress
kind

[options]
bmc: mode bmc
bmc: depth 15
failure: mode prove
kind: mode prove
kind: depth 2
progress: mode bmc
progress: depth 20

[engines]
bmc: abc bmc3
failure: abc pdr
kind: smtbmc yices
progress: abc bmc3

[script]
bmc: read_slang -I include -D FORMAL ynk_link_crc.v ynk_link_tx.v ynk_link_rx.v ynk_formal_link.sv --top ynk_formal_link
failure: read_slang -I include -D FORMAL -D INVARIANTS -D FAILURE ynk_link_crc.v ynk_link_tx.v ynk_link_rx.v ynk_formal_link.sv --top ynk_formal_link
kind: read_slang -I include -D FORMAL -D INVARIANTS -D FLIT_INVARIANTS ynk_formal_crc.v ynk_link_tx.v ynk_link_rx.v ynk_formal_link.sv --top ynk_formal_link
progress: read_slang -I include -D FORMAL -D PROGRESS ynk_link_crc.v ynk_link_tx.v ynk_link_rx.v ynk_formal_link.sv --top ynk_formal_link
prep -top ynk_formal_link

[files]
include/ynk_defs.vh ../../rtl/include/ynk_defs.vh
link/ynk_link_crc_table.vh ../../rtl/link/ynk_link_crc_table.vh
ynk_link_crc.v ../../rtl/link/ynk_link_crc.v
ynk_link_tx.v ../../rtl/link/ynk_link_tx.v
ynk_link_rx.v ../../rtl/link/ynk_link_rx.v
ynk_formal_link.sv
ynk_formal_crc.v
