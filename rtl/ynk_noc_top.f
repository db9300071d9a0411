rtl/common/ynk_lbdr.v
rtl/common/ynk_tree_route.v
rtl/common/ynk_rr_arb.v
rtl/common/ynk_onehot_index.v
rtl/common/ynk_fifo.v
rtl/link/ynk_link_crc.v
rtl/link/ynk_link_tx.v
rtl/link/ynk_link_rx.v
rtl/router/ynk_prio_rr.v
rtl/router/ynk_route_compute.v
rtl/router/ynk_own_export.v
rtl/router/ynk_input_buffer.v
rtl/router/ynk_input_route.v
rtl/router/ynk_input_unit.v
rtl/router/ynk_vc_sw_alloc.v
rtl/router/ynk_crossbar.v
rtl/router/ynk_output_unit.v
rtl/router/ynk_router.v
rtl/mesh/ynk_channel.v
rtl/mesh/ynk_mesh_links.v
rtl/common/ynk_ram_1r1w.v
rtl/xni/ynk_rr_pick.v
rtl/cfg/ynk_cfg_down_stage.v
rtl/cfg/ynk_cfg_reduce_stage.v
rtl/cfg/ynk_cfg_log.v
rtl/cfg/ynk_reconf_seq.v
rtl/cfg/ynk_part_ctrl.v
rtl/cfg/ynk_cfg_node.v
rtl/cfg/ynk_xni_node.v
rtl/cfg/ynk_cfg_tree.v
rtl/xni/ynk_xni_table.v
rtl/xni/ynk_xni_wdata.v
rtl/xni/ynk_xni_pack.v
rtl/xni/ynk_xni_grant.v
rtl/xni/ynk_target_ni.v
rtl/tni/ynk_tni_regulator.v
rtl/tni/ynk_tni_axi_intake.v
rtl/tni/ynk_tni_axi_split.v
rtl/tni/ynk_tni_axi_table.v
rtl/tni/ynk_tni_axi_wdata.v
rtl/tni/ynk_tni_axi_inject.v
rtl/tni/ynk_tni_axi_rsp.v
rtl/tni/ynk_tni_axi_rchan.v
rtl/tni/ynk_tni_axi.v
rtl/tni/ynk_tni_stream_in.v
rtl/tni/ynk_tni_stream_out.v
rtl/tni/ynk_tni_stream_local.v
rtl/tni/ynk_tni_bcast.v
rtl/tni/ynk_tni_inject.v
rtl/tni/ynk_tni_eject.v
rtl/tni/ynk_tile_ni.v
rtl/top/ynk_tile.v
rtl/top/ynk_noc_top.v
