# Configuration fabric of the 8x8 mesh, ASAP7
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME        = ynk_cfg_fabric
export VERILOG_FILES      = $(call rtl_files,rtl/cfg/*.v rtl/xni/ynk_rr_pick.v)
export VERILOG_TOP_PARAMS = MESH_X 8 MESH_Y 8
