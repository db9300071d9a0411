# Shared ASAP7 flow settings
SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# Expand a file list or a glob under the repository
file_list = $(if $(1),$(addprefix $(REPO_DIR)/,$(shell grep -v '^\s*\#' $(REPO_DIR)/$(1))))
rtl_files = $(sort $(wildcard $(addprefix $(REPO_DIR)/,$(1))))

export PLATFORM             = asap7
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/include
export SDC_FILE             = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =
export SYNTH_HIERARCHICAL   = 1
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*

export CORE_UTILIZATION     = 55
export PLACE_DENSITY        = 0.60
