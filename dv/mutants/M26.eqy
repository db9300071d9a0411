# Mutant M26 equivalence, run by dv/mutants/run.py from the repository root
[gold]
read_verilog -Irtl/include rtl/tni/ynk_tni_axi_inject.v rtl/common/ynk_lbdr.v rtl/common/ynk_ram_1r1w.v rtl/common/ynk_rr_arb.v rtl/common/ynk_onehot_index.v rtl/tni/ynk_tni_regulator.v
prep -top ynk_tni_axi_inject

[gate]
read_verilog -Ibuild/mutants/M26/rtl/include build/mutants/M26/rtl/tni/ynk_tni_axi_inject.v build/mutants/M26/rtl/common/ynk_lbdr.v build/mutants/M26/rtl/common/ynk_ram_1r1w.v build/mutants/M26/rtl/common/ynk_rr_arb.v build/mutants/M26/rtl/common/ynk_onehot_index.v build/mutants/M26/rtl/tni/ynk_tni_regulator.v
prep -top ynk_tni_axi_inject

[strategy sat]
use sat
depth 1
