# Mutant M50 equivalence, run by dv/mutants/run.py from the repository root.
# The controller is read at 2x2 and flattened. The mutated bit is the op code of
# the isolate word, which no mesh size changes. Only the ports, the registers and
# the nets of the sequencer and the log are matched, because matching every net
# splits the event picker into thousands of partitions that do not finish within
# the run limit.
[gold]
read_verilog -Irtl/include rtl/cfg/ynk_part_ctrl.v rtl/cfg/ynk_cfg_log.v rtl/cfg/ynk_reconf_seq.v rtl/xni/ynk_rr_pick.v
chparam -set MESH_X 2 -set MESH_Y 2 ynk_part_ctrl
prep -flatten -top ynk_part_ctrl

[gate]
read_verilog -Ibuild/mutants/M50/rtl/include build/mutants/M50/rtl/cfg/ynk_part_ctrl.v build/mutants/M50/rtl/cfg/ynk_cfg_log.v build/mutants/M50/rtl/cfg/ynk_reconf_seq.v build/mutants/M50/rtl/xni/ynk_rr_pick.v
chparam -set MESH_X 2 -set MESH_Y 2 ynk_part_ctrl
prep -flatten -top ynk_part_ctrl

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match fuse
gold-match s_*
gold-match idle_all
gold-match evt_pending
gold-match irq
gold-match init_done
gold-match m_ct_word
gold-match stop
gold-match drain_prio
gold-match *_reg
gold-match *.*_reg
gold-match u_seq.*
gold-match u_log.*

[strategy sat]
use sat
depth 1
