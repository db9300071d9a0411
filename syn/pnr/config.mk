# Reduced router, NIs and 2x2 mesh for layout, ASAP7
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

PNR_TOP ?= router
PNR_OUT ?= $(REPO_DIR)/build/pnr

# Reduced parameters of every layout run
# FLIT_WIDTH 192 is the narrowest width that holds the memory header whole,
# and the routers of a mesh must take the flit width of its NIs.
PNR_FLIT_WIDTH  ?= 192
PNR_DATA_WIDTH  ?= 64
PNR_ADDR_WIDTH  ?= 40
PNR_VC_DEPTH    ?= 2
PNR_RETRY_DEPTH ?= 4
PNR_TNI_ENTRIES ?= 8
PNR_XNI_ENTRIES ?= 8

PNR_MESH_PARAMS = MESH_X 2 MESH_Y 2 FLIT_WIDTH $(PNR_FLIT_WIDTH) VC_DEPTH $(PNR_VC_DEPTH)
PNR_NI_PARAMS   = $(PNR_MESH_PARAMS) DATA_WIDTH $(PNR_DATA_WIDTH) ADDR_WIDTH $(PNR_ADDR_WIDTH)

# Neighbour clock latency of each run in ps, at most the smallest insertion
# delay at BC of the block on the other side of its ports
PNR_LATENCY_input_mesh = 80  # router flops one input unit tree later, 86 ps
PNR_LATENCY_input_lm   = 80  # router flops one input unit tree later, 86 ps
PNR_LATENCY_link_tx    = 50  # router flops one transmitter tree later, 65 ps
PNR_LATENCY_router     = 50  # a neighbour's link transmitter, 65 ps
PNR_LATENCY_tile_ni    = 0   # the tile's agent, not laid out here
PNR_LATENCY_target_ni  = 0   # the controller, not laid out here
PNR_LATENCY_mesh       = 0   # agents and controllers, not laid out here
export YNK_CLK_INSERTION ?= $(strip $(PNR_LATENCY_$(PNR_TOP)))

# Abstract, layout and libraries of a finished block run
pnr_block = $(PNR_OUT)/$(1)/work/results/asap7/pnr_$(1)/base/$(2)
pnr_lefs  = $(foreach run,$(1),$(call pnr_block,$(run),$(PNR_MACRO_$(run)).lef))
pnr_gds   = $(foreach run,$(1),$(call pnr_block,$(run),6_final.gds))
pnr_libs  = $(foreach run,$(1),$(call pnr_block,$(run),$(PNR_MACRO_$(run))_$(2).lib))
pnr_abstracts = $(call pnr_lefs,$(1)) $(call pnr_gds,$(1)) $(call pnr_libs,$(1),WC) \
                $(call pnr_libs,$(1),BC)

# Block macros of the router: one input unit for the four mesh ports, one for
# L and M, and one link transmitter for the four links
PNR_INPUTS = input_mesh input_lm
PNR_ROUTER_BLOCKS = $(PNR_INPUTS) link_tx
PNR_LT_PICK_input_mesh = 1
PNR_LT_PICK_input_lm   = 0
$(foreach run,$(PNR_INPUTS),$(eval PNR_MACRO_$(run) = ynk_input_unit_$(run:input_%=%)))
PNR_MACRO_link_tx   = ynk_link_tx_macro
PNR_MACRO_router    = ynk_router
PNR_MACRO_tile_ni   = ynk_tile_ni
PNR_MACRO_target_ni = ynk_target_ni

# Input unit of one port kind, with its port identity as a pin
ifneq ($(filter $(PNR_TOP),$(PNR_INPUTS)),)
export DESIGN_NAME        = $(PNR_MACRO_$(PNR_TOP))
export VERILOG_FILES      = $(call file_list,rtl/ynk_router.f) $(SYN_DIR)/pnr/ynk_pnr_input.v
export VERILOG_DEFINES    = -DYNK_PNR_INPUT=$(DESIGN_NAME)
export VERILOG_TOP_PARAMS = FLIT_WIDTH $(PNR_FLIT_WIDTH) VC_DEPTH $(PNR_VC_DEPTH) NUM_PORTS 6 \
                            HAS_M 1 LT_PICK $(PNR_LT_PICK_$(PNR_TOP))
export PDN_TCL            = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
endif

# The L and M input units take their inputs straight from NI registers
ifeq ($(PNR_TOP),input_lm)
export YNK_NI_FED_INPUTS = 1
endif

# Link transmitter
ifeq ($(PNR_TOP),link_tx)
export DESIGN_NAME        = ynk_link_tx_macro
export VERILOG_FILES      = $(call file_list,rtl/ynk_router.f) $(SYN_DIR)/pnr/ynk_pnr_link_tx.v
export VERILOG_TOP_PARAMS = FLIT_WIDTH $(PNR_FLIT_WIDTH) RETRY_DEPTH $(PNR_RETRY_DEPTH)
export PDN_TCL            = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
endif

# Router with the M port from its block macros, also the router macro of the
# mesh. PNR_INPUT_MACROS 0 keeps the blocks in the router.
PNR_INPUT_MACROS ?= 1

ifeq ($(PNR_TOP),router)
export DESIGN_NAME        = ynk_router
export VERILOG_FILES      = $(call file_list,rtl/ynk_router.f)
export VERILOG_TOP_PARAMS = HAS_M 1 FLIT_WIDTH $(PNR_FLIT_WIDTH) VC_DEPTH $(PNR_VC_DEPTH) \
                            RETRY_DEPTH $(PNR_RETRY_DEPTH)
endif

ifeq ($(PNR_TOP)$(PNR_INPUT_MACROS),router1)
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/pnr/router_macros.tcl

# Flatten the rest of the router, because the pass that keeps large modules
# needs a size for every black box.
export SYNTH_HIERARCHICAL = 0

PNR_BLOCK_RUNS = $(PNR_ROUTER_BLOCKS)
export ADDITIONAL_LEFS = $(call pnr_lefs,$(PNR_BLOCK_RUNS))
export ADDITIONAL_GDS  = $(call pnr_gds,$(PNR_BLOCK_RUNS))
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(call pnr_libs,$(PNR_BLOCK_RUNS),WC)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(call pnr_libs,$(PNR_BLOCK_RUNS),BC)

# Strap the block macros on M5 and M6 and bring the router grid out on M6
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# Leave room for the M5 and M6 core ring, which needs about 1.7 um outside
# the core
export CORE_MARGIN = 2

# Keep 10 um of rows around every macro, because with the platform's 2 um the
# macros sit on the die edge and the buffers of the ports beside them cannot
# be legalized. The lower utilization leaves room for the wider halos.
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 45
endif

# Tile NI macro
ifeq ($(PNR_TOP),tile_ni)
export DESIGN_NAME        = ynk_tile_ni
export VERILOG_FILES      = $(call rtl_files,rtl/common/*.v rtl/tni/*.v)
export VERILOG_TOP_PARAMS = $(PNR_NI_PARAMS) TNI_ENTRIES $(PNR_TNI_ENTRIES)
export PDN_TCL            = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# Spread the tile NI, because at 55% the hold buffers of its agent ports
# leave M2 to M5 congested after global routing
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.50

# Keep three tracks between pins, because the pins gather on one stretch of
# the bottom edge and leave it congested with their hold buffers
export PLACE_PINS_ARGS  = -min_distance 3 -min_distance_in_tracks
endif

# Target NI macro, one for both controllers because CTRL_INDEX changes no logic
ifeq ($(PNR_TOP),target_ni)
export DESIGN_NAME        = ynk_target_ni
export VERILOG_FILES      = $(call rtl_files,rtl/common/*.v rtl/xni/*.v)
export VERILOG_TOP_PARAMS = $(PNR_NI_PARAMS) XNI_ENTRIES $(PNR_XNI_ENTRIES)
export PDN_TCL            = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
endif

# 2x2 mesh with four tile NIs and two target NIs, from the block macros.
# PNR_BLOCK_MACROS 0 synthesizes the blocks in the mesh instead, which gives
# the whole netlist of the gate-level test.
PNR_BLOCK_MACROS ?= 1

ifeq ($(PNR_TOP),mesh)
export DESIGN_NAME        = ynk_noc_top
export VERILOG_FILES      = $(call file_list,rtl/ynk_noc_top.f)
export VERILOG_TOP_PARAMS = $(PNR_NI_PARAMS) RETRY_DEPTH $(PNR_RETRY_DEPTH) \
                            TNI_ENTRIES $(PNR_TNI_ENTRIES) XNI_ENTRIES $(PNR_XNI_ENTRIES)
endif

ifeq ($(PNR_TOP)$(PNR_BLOCK_MACROS),mesh1)
PNR_BLOCKS = router tile_ni target_ni

# Blackbox the blocks in synthesis and give their libraries to timing only,
# because the flow rejects a parameterized instance of a library cell.
export SYNTH_BLACKBOXES       = $(addprefix ynk_,$(PNR_BLOCKS))
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/pnr/blocks.tcl

# Flatten the glue around the blocks, because the pass that keeps large
# modules needs a size for every black box and stops without one.
export SYNTH_HIERARCHICAL = 0

# The router abstract holds the input unit macros, and its layout merges
# their GDS, so the mesh lists only its own three blocks.
PNR_BLOCK_RUNS = $(PNR_BLOCKS)
export ADDITIONAL_LEFS = $(call pnr_lefs,$(PNR_BLOCK_RUNS))
export ADDITIONAL_GDS  = $(call pnr_gds,$(PNR_BLOCK_RUNS))
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(call pnr_libs,$(PNR_BLOCK_RUNS),WC)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(call pnr_libs,$(PNR_BLOCK_RUNS),BC)

# Strap the NIs on M5 and M6 and the router, whose grid ends on M6, on M7
export PDN_TCL           = $(SYN_DIR)/pnr/pdn_mesh.tcl
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2
export CORE_MARGIN       = 2

# Keep rows for the port buffers between the macros and the die edge, as in
# the router run
export MACRO_PLACE_HALO = 10 10
endif

# Map every RAM wrapper over 4,096 bits to register-file macros, as in synthesis
ifneq ($(filter $(PNR_TOP),tile_ni target_ni mesh),)
export VERILOG_DEFINES  = -DYNK_RAM_MACRO
export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS += $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
endif

# Route every block below the layer on which its parent straps it: the
# input units, link transmitters and NIs up to M5 under the M6 straps of the
# router and the mesh, and the router up to M6 under the M7 straps of the
# mesh. An abstract obstructs every layer that its block routes on.
ifneq ($(filter $(PNR_TOP),$(PNR_ROUTER_BLOCKS) tile_ni target_ni),)
export MAX_ROUTING_LAYER = M5
endif
ifeq ($(PNR_TOP),router)
export MAX_ROUTING_LAYER = M6
endif

# List the block runs that have left no abstract, so make pnr can refuse to
# start a run that would stop on a missing file
PNR_MISSING_RUNS = $(foreach run,$(PNR_BLOCK_RUNS),$(if \
  $(filter-out $(wildcard $(call pnr_abstracts,$(run))),$(call pnr_abstracts,$(run))),$(run)))

# Chain the block runs from make pnr instead of the BLOCKS variable, because
# with two corners an abstract holds one library per corner and BLOCKS expects
# a single typical one.
export DESIGN_NICKNAME = pnr_$(PNR_TOP)

# Keep the VC buffers in flops, because the input unit reads the head of
# every VC in the same cycle, which a 1R1W macro cannot do.
export SYNTH_MEMORY_MAX_BITS = 16384

# Repair hold with 2 ps to spare, because detailed routing can take back
# part of a picosecond of the hold slack that repair leaves at BC. A 10 ps
# margin runs the link transmitter out of hold buffers in clock tree repair.
export HOLD_SLACK_MARGIN = 2

# Lift the hold buffer cap of the repairs after clock tree synthesis and
# global routing
export PRE_CTS_TCL          = $(SYN_DIR)/pnr/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr/hold_repair.tcl

# Record per-corner slack and power for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr/corners.tcl
