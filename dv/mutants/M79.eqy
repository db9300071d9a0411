# Mutant M79 equivalence, run by dv/mutants/run.py from the repository root.
# The node sits behind the register map of ynk_part_ctrl, which lets no read of
# an index outside XNI_READABLE (or XNI_SHADOWED for the active copy) reach it.
# ynk_mutant_xni_env applies that map, and the nets between the map and the read
# mux stay unmatched, so that the map is inside the proof.
[gold]
read_verilog -Irtl/include rtl/cfg/ynk_xni_node.v dv/mutants/ynk_mutant_xni_env.v
prep -flatten -top ynk_mutant_xni_env

[gate]
read_verilog -Ibuild/mutants/M79/rtl/include build/mutants/M79/rtl/cfg/ynk_xni_node.v dv/mutants/ynk_mutant_xni_env.v
prep -flatten -top ynk_mutant_xni_env

[match *]
gold-nomatch env_*
gold-nomatch u_node.s_ct_word
gold-nomatch u_node.ct_*
gold-nomatch u_node.hit_own
gold-nomatch u_node.wr_hit
gold-nomatch u_node.rd_hit
gold-nomatch u_node.commit
gold-nomatch u_node.quota_index
gold-nomatch u_node.quota_shadow_word
gold-nomatch u_node.quota_active_word
gold-nomatch u_node.rd_word
gold-nomatch u_node.rd_event
gold-nomatch u_node.rd_lost

[strategy sat]
use sat
depth 1
