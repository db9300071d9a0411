# Target NI, ASAP7, full size unless TARGET_NI_PARAMS adds parameters
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME        = ynk_target_ni
export VERILOG_FILES      = $(call rtl_files,rtl/common/*.v rtl/xni/*.v)
TARGET_NI_PARAMS ?=
export VERILOG_TOP_PARAMS = CTRL_INDEX 0 $(TARGET_NI_PARAMS)
export VERILOG_DEFINES    = -DYNK_RAM_MACRO

# Register-file macros for the 64-entry line RAMs
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
