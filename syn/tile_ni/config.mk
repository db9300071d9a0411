# Full-size tile NI, ASAP7
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME    = ynk_tile_ni
export VERILOG_FILES  = $(call rtl_files,rtl/common/*.v rtl/tni/*.v)
export VERILOG_DEFINES = -DYNK_RAM_MACRO

# Register-file macros for the 64-entry line RAMs
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
