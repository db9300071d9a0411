-Irtl/include
-Idv/unit
rtl/xni/ynk_rr_pick.v
rtl/cfg/ynk_cfg_down_stage.v
rtl/cfg/ynk_cfg_reduce_stage.v
rtl/cfg/ynk_cfg_log.v
rtl/cfg/ynk_reconf_seq.v
rtl/cfg/ynk_part_ctrl.v
rtl/cfg/ynk_cfg_node.v
rtl/cfg/ynk_xni_node.v
rtl/cfg/ynk_cfg_tree.v
rtl/cfg/ynk_cfg_fabric.v
dv/bind/ynk_cfg_chk.sv
dv/bind/ynk_cfg_node_chk.sv
dv/bind/ynk_cfg_bind.sv
dv/unit/cfg/tb_cfg.sv
