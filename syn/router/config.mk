# Full-size router, ASAP7
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

ROUTER_HAS_M ?= 0

export DESIGN_NAME        = ynk_router
export DESIGN_NICKNAME    = ynk_router_m$(ROUTER_HAS_M)
export VERILOG_FILES      = $(call flist,rtl/ynk_router.f)
export VERILOG_TOP_PARAMS = HAS_M $(ROUTER_HAS_M)

# Keep the VC and retry buffers as flops, because each is read by several
# ports in one cycle. One input unit holds at most 11,320 bits.
export SYNTH_MEMORY_MAX_BITS = 16384
