# Full-size tile, router with the M port, ASAP7
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

TILE_HAS_M ?= 1

export DESIGN_NAME        = ynk_tile
export DESIGN_NICKNAME    = ynk_tile_m$(TILE_HAS_M)
export VERILOG_FILES      = $(call rtl_files,rtl/common/*.v rtl/link/*.v rtl/router/*.v rtl/tni/*.v \
                              rtl/cfg/ynk_cfg_node.v rtl/top/ynk_tile.v)
export VERILOG_TOP_PARAMS = HAS_M $(TILE_HAS_M)
export VERILOG_DEFINES    = -DYNK_RAM_MACRO

# Keep the router VC buffers in flops, as in the router config
export SYNTH_MEMORY_MAX_BITS = 16384

# Register-file macros for the NI's 64-entry line RAMs
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
