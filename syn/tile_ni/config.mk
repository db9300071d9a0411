# Tile NI, ASAP7, full size unless TILE_NI_PARAMS overrides parameters
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME    = ynk_tile_ni
export VERILOG_FILES  = $(call rtl_files,rtl/common/*.v rtl/tni/*.v)
export VERILOG_DEFINES = -DYNK_RAM_MACRO

TILE_NI_PARAMS ?=
export VERILOG_TOP_PARAMS = $(TILE_NI_PARAMS)

# Register-file macros for the 64-entry line RAMs
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
