# Mutant M50 equivalence, run by dv/mutants/run.py from the repository root.
# The controller is read at 2x2. The mutated bit is the op code of the isolate
# word, which no mesh size changes.
[gold]
read_verilog -Irtl/include rtl/cfg/ynk_part_ctrl.v rtl/cfg/ynk_cfg_log.v rtl/cfg/ynk_reconf_seq.v rtl/xni/ynk_rr_pick.v
chparam -set MESH_X 2 -set MESH_Y 2 ynk_part_ctrl
prep -top ynk_part_ctrl

[gate]
read_verilog -Ibuild/mutants/M50/rtl/include build/mutants/M50/rtl/cfg/ynk_part_ctrl.v build/mutants/M50/rtl/cfg/ynk_cfg_log.v build/mutants/M50/rtl/cfg/ynk_reconf_seq.v build/mutants/M50/rtl/xni/ynk_rr_pick.v
chparam -set MESH_X 2 -set MESH_Y 2 ynk_part_ctrl
prep -top ynk_part_ctrl

[strategy sat]
use sat
depth 1
