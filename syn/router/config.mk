# Full-size router, ASAP7
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

ROUTER_HAS_M ?= 0

export DESIGN_NAME        = ynk_router
export DESIGN_NICKNAME    = ynk_router_m$(ROUTER_HAS_M)
export VERILOG_FILES      = $(call file_list,rtl/ynk_router.f)
export VERILOG_TOP_PARAMS = HAS_M $(ROUTER_HAS_M)

# Keep the VC buffers in flops, because the input unit reads the head of
# every VC in the same cycle, which a 1R1W macro cannot do. One input unit
# holds 7,075 bits (five VCs of five 283-bit flits).
export SYNTH_MEMORY_MAX_BITS = 16384
