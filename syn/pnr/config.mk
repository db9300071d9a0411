# Reduced router or 2x2 mesh with its interfaces, ASAP7
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

PNR_TOP ?= router

# Reduced router, 6 ports
ifeq ($(PNR_TOP),router)
export DESIGN_NAME        = ynk_router
export DESIGN_NICKNAME    = ynk_router_small
export VERILOG_FILES      = $(call file_list,rtl/ynk_router.f)
export VERILOG_TOP_PARAMS = HAS_M 1 FLIT_WIDTH 8 VC_DEPTH 2 RETRY_DEPTH 8
endif

# 2x2 mesh with four tile NIs and two target NIs
ifeq ($(PNR_TOP),mesh)
export DESIGN_NAME        = ynk_noc_top
export DESIGN_NICKNAME    = ynk_mesh2x2
export VERILOG_FILES      = $(call rtl_files,rtl/common/*.v rtl/link/*.v rtl/router/*.v rtl/mesh/*.v \
                              rtl/tni/*.v rtl/xni/*.v rtl/cfg/*.v rtl/top/*.v)
export VERILOG_TOP_PARAMS = MESH_X 2 MESH_Y 2 VC_DEPTH 2 RETRY_DEPTH 8 TNI_ENTRIES 8 XNI_ENTRIES 8
endif

# Keep the VC buffers in flops, because the input unit reads the head of
# every VC in the same cycle, which a 1R1W macro cannot do. The limit
# is set for the full-size router.
export SYNTH_MEMORY_MAX_BITS = 16384
