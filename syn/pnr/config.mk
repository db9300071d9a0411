# Reduced router, NIs and 2x2 mesh for layout, ASAP7
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

PNR_TOP ?= router
PNR_OUT ?= $(REPO_DIR)/build/pnr

# Reduced parameters of every layout run
PNR_FLIT_WIDTH  ?= 8
PNR_DATA_WIDTH  ?= 256
PNR_ADDR_WIDTH  ?= 40
PNR_VC_DEPTH    ?= 2
PNR_RETRY_DEPTH ?= 4
PNR_TNI_ENTRIES ?= 8
PNR_XNI_ENTRIES ?= 8

PNR_MESH_PARAMS = MESH_X 2 MESH_Y 2 FLIT_WIDTH $(PNR_FLIT_WIDTH) VC_DEPTH $(PNR_VC_DEPTH)
PNR_NI_PARAMS   = $(PNR_MESH_PARAMS) DATA_WIDTH $(PNR_DATA_WIDTH) ADDR_WIDTH $(PNR_ADDR_WIDTH)

# Router with the M port, also the router macro of the mesh
ifeq ($(PNR_TOP),router)
export DESIGN_NAME        = ynk_router
export VERILOG_FILES      = $(call file_list,rtl/ynk_router.f)
export VERILOG_TOP_PARAMS = HAS_M 1 FLIT_WIDTH $(PNR_FLIT_WIDTH) VC_DEPTH $(PNR_VC_DEPTH) \
                            RETRY_DEPTH $(PNR_RETRY_DEPTH)
endif

# Tile NI macro
ifeq ($(PNR_TOP),tile_ni)
export DESIGN_NAME        = ynk_tile_ni
export VERILOG_FILES      = $(call rtl_files,rtl/common/*.v rtl/tni/*.v)
export VERILOG_TOP_PARAMS = $(PNR_NI_PARAMS) TNI_ENTRIES $(PNR_TNI_ENTRIES)
endif

# Target NI macro, one for both controllers because CTRL_INDEX changes no logic
ifeq ($(PNR_TOP),target_ni)
export DESIGN_NAME        = ynk_target_ni
export VERILOG_FILES      = $(call rtl_files,rtl/common/*.v rtl/xni/*.v)
export VERILOG_TOP_PARAMS = $(PNR_NI_PARAMS) XNI_ENTRIES $(PNR_XNI_ENTRIES)
endif

# 2x2 mesh with four tile NIs and two target NIs, from the block macros
ifeq ($(PNR_TOP),mesh)
PNR_BLOCKS = router tile_ni target_ni
pnr_block = $(PNR_OUT)/$(1)/work/results/asap7/pnr_$(1)/base/$(2)

export DESIGN_NAME        = ynk_noc_top
export VERILOG_FILES      = $(call file_list,rtl/ynk_noc_top.f)
export VERILOG_TOP_PARAMS = $(PNR_NI_PARAMS) RETRY_DEPTH $(PNR_RETRY_DEPTH) \
                            TNI_ENTRIES $(PNR_TNI_ENTRIES) XNI_ENTRIES $(PNR_XNI_ENTRIES)

# Blackbox the blocks in synthesis and give their libraries to timing only,
# because the flow rejects a parameterized instance of a library cell.
export SYNTH_BLACKBOXES       = $(addprefix ynk_,$(PNR_BLOCKS))
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/pnr/blocks.tcl

# Flatten the glue around the blocks, because the pass that keeps large
# modules needs a size for every black box and stops without one.
export SYNTH_HIERARCHICAL = 0

export ADDITIONAL_LEFS = $(foreach block,$(PNR_BLOCKS),$(call pnr_block,$(block),ynk_$(block).lef))
export ADDITIONAL_GDS  = $(foreach block,$(PNR_BLOCKS),$(call pnr_block,$(block),6_final.gds))
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) \
                         $(foreach block,$(PNR_BLOCKS),$(call pnr_block,$(block),ynk_$(block)_WC.lib))
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) \
                         $(foreach block,$(PNR_BLOCKS),$(call pnr_block,$(block),ynk_$(block)_BC.lib))

# Connect the block grids on M5 and M6, as the platform does for BLOCKS
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2
endif

# Map every RAM wrapper over 4,096 bits to register-file macros, as in synthesis
ifneq ($(PNR_TOP),router)
export VERILOG_DEFINES  = -DYNK_RAM_MACRO
export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS += $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
endif

# Chain the block runs from make pnr instead of the BLOCKS variable, because
# with two corners an abstract holds one library per corner and BLOCKS expects
# a single typical one.
export DESIGN_NICKNAME = pnr_$(PNR_TOP)

# Keep the VC buffers in flops, because the input unit reads the head of
# every VC in the same cycle, which a 1R1W macro cannot do.
export SYNTH_MEMORY_MAX_BITS = 16384

# Record per-corner slack and power for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr/corners.tcl
