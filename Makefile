# Yankton-NoC build and check targets

SHELL      := /bin/bash
BUILD      ?= build/make
VERILATOR  ?= verilator
PYTHON     ?= python3
VJOBS      ?= 2
INC        := -Irtl/include
SIM_FLAGS  := --binary --timing --assert -j $(VJOBS) -Wno-fatal -Wno-lint -Wno-style
SUITE      := $(PYTHON) dv/run_suite.py

# Longest first, so that make -j starts them early and the run does not end on one of them
SHIPPED    := ynk_noc_top ynk_mesh ynk_router
SUITES     := top mesh top_noise cfg router_small router tni_axi config xni_small tni xni alloc tni_narrow \
              xni_narrow link tni_axi_narrow regs cases bcast

# The suites that coverage measures build once, with coverage counters, and leave their data
# in COVER_DATA
COVER_SUITES := alloc router_small link cfg xni_small tni tni_axi top
COVER_DATA   := $(BUILD)/coverage/data
COVER_FLAGS  := --coverage-line --coverage-user --coverage-per-instance
COVER_FILE    = +verilator+coverage+file+$(COVER_DATA)/$(1).dat

# Keep loops of more than 1,000 statements as loops. Verilator inlines a testbench task at
# every call and then unrolls the loops around it, which gives the router testbench 48 MB
# of C++ at the default limit of 30,000 statements and 32 MB at this one.
UNROLL       := --unroll-stmts 1000

# Compile the C++ of a unit whose tests run for seconds at -O0, which halves its compile.
# The cfg suite runs in 27 s at -O0 and 8 s at -O1, against a compile of 75 s and 153 s
# of processor time, so it is one of them. The 2x2 top level runs for minutes and is
# compiled at -O1 (TOP_OPT).
QUICK_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
QUICK_SIM    := $(VERILATOR) $(SIM_FLAGS) $(UNROLL) $(addprefix -MAKEFLAGS ,$(QUICK_OPT))

# Cache the C++ objects of the builds when ccache is installed. Every testbench build
# compiles the same Verilator runtime, which the cache then compiles once per flag set.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_DEPEND ?= 1
endif

# A clean clone has no build folder; the suites write their logs into it
$(shell mkdir -p $(BUILD) $(COVER_DATA))

.PHONY: all lint $(addprefix lint-,$(SHIPPED)) elab test test-full test-full-mesh test-full-top test-full-noise sweep coverage model formal mutants clean $(addprefix test-,$(SUITES))

all: lint test elab

# Verilator 5 runs its whole pipeline under --lint-only, up to C++ that it then discards.
# Turn off the optimizations that only shape that C++. DFG can only remove dependences,
# so a combinational loop is still reported as UNOPTFLAT without it.
LINT_FAST := -fno-dfg -fno-life -fno-life-post -fno-localize -fno-combine -fno-subst \
             -fno-subst-const -fno-expand -fno-merge-cond -fno-reloop -fno-func-opt

# Verilator lints the mesh build at 2x2. Its routers take only HAS_M from their position,
# so the 2x2 mesh holds every router variant of the 8x8 mesh, and ynk_mesh.v reaches every
# generate branch there. slang still elaborates the mesh at 8x8.
LINT_PARAMS_ynk_mesh := -GMESH_X=2 -GMESH_Y=2

# Lint every shipped build with Verilator and slang, one target per build so they run side by side
lint: $(addprefix lint-,$(SHIPPED))
	@echo "lint: clean"

$(addprefix lint-,$(SHIPPED)): lint-%:
	@echo "lint: verilator $*$(if $(LINT_PARAMS_$*), at $(LINT_PARAMS_$*))"
	@$(VERILATOR) --lint-only -Wall $(LINT_FAST) $(INC) -f rtl/$*.f --top-module $* $(LINT_PARAMS_$*)
	@echo "lint: slang $*"
	@slang --std 1364-2005 -q $(INC) -f rtl/$*.f --top $*

# Read the router and the 2x2 top level in Yosys and reject latches, loops and bad nets.
# Yosys elaborates every instance separately, so the 8x8 top does not fit here; the
# 2x2 top holds every module kind and the same generate loops.
ELAB_RUNS := ynk_router:HAS_M=0 ynk_router:HAS_M=1 ynk_noc_top:MESH_X=2,MESH_Y=2

elab:
	@set -e; mkdir -p $(BUILD)/elab; for run in $(ELAB_RUNS); do \
	  top=$${run%%:*}; params=$${run#*:}; \
	  echo "elab: $$top $$params"; \
	  ELAB_TOP=$$top ELAB_FLIST=rtl/$$top.f ELAB_PARAMS="$${params//,/ }" \
	    yosys -q -l $(BUILD)/elab/$$top.$$params.log -c syn/elab.tcl; \
	done; echo "elab: clean"

# Self-checking tests, one suite per unit plus the top level
test: $(addprefix test-,$(SUITES))
	@$(PYTHON) dv/test_summary.py $(SUITES)

test-regs:
	@$(SUITE) regs -- $(PYTHON) dv/tests/check_regs.py

test-config:
	@$(SUITE) config -- $(PYTHON) dv/config/test_config.py

test-cases:
	@$(SUITE) cases -- $(PYTHON) dv/config/ynk_cfgcheck.py $(wildcard dv/tests/cases/*.apb)

test-alloc:
	@rm -f $(COVER_DATA)/alloc.dat
	@$(SUITE) alloc -- bash -c "$(QUICK_SIM) $(COVER_FLAGS) -f dv/unit/alloc/tb_alloc.f --top-module tb_alloc \
	  -Mdir $(BUILD)/alloc -o tb_alloc > $(BUILD)/alloc.log 2>&1 && $(BUILD)/alloc/tb_alloc $(call COVER_FILE,alloc)"

test-router:
	@$(SUITE) router -- bash -c "$(QUICK_SIM) -f dv/unit/router/tb_router.f dv/bind/ynk_formal_router_chk.sv dv/bind/ynk_formal_bind.sv --top-module tb_router \
	  -Mdir $(BUILD)/router -o tb_router > $(BUILD)/router.log 2>&1 && $(BUILD)/router/tb_router"

test-router_small:
	@rm -f $(COVER_DATA)/router_small.dat
	@$(SUITE) router_small -- bash -c "$(QUICK_SIM) $(COVER_FLAGS) -f dv/unit/router/tb_router.f dv/bind/ynk_formal_router_chk.sv dv/bind/ynk_formal_bind.sv \
	  dv/bind/ynk_cover_router.sv dv/bind/ynk_cover_link.sv --top-module tb_router \
	  -GVC_DEPTH=2 -GFW=64 -Mdir $(BUILD)/router_small -o tb_router > $(BUILD)/router_small.log 2>&1 \
	  && $(BUILD)/router_small/tb_router $(call COVER_FILE,router_small)"

test-link:
	@rm -f $(COVER_DATA)/link.dat
	@$(SUITE) link -- bash -c "$(QUICK_SIM) $(COVER_FLAGS) -f dv/unit/link/tb_link.f \
	  dv/bind/ynk_formal_link_chk.sv dv/bind/ynk_formal_link_bind.sv dv/bind/ynk_cover_link.sv --top-module tb_link \
	  -Mdir $(BUILD)/link -o tb_link > $(BUILD)/link.log 2>&1 && $(BUILD)/link/tb_link +verilator+seed+1 $(call COVER_FILE,link)"

# The mesh runs at 4x4 here, with its C++ at -O0, which saves more compile time than its two
# runs lose. The 8x8 mesh is in test-full because of its build time.
MESH_RUN = $(VERILATOR) $(SIM_FLAGS) -fno-inline -f dv/unit/mesh/tb_mesh.f --top-module tb_mesh

# The random load of the mesh testbench is capped by the busiest channel of its routes
MESH_PEAK = $(PYTHON) dv/config/ynk_cfgcheck.py --mesh-bench

test-mesh:
	@$(SUITE) mesh -- bash -c "peak=\$$($(MESH_PEAK) 4x4) && echo \"busiest channel \$$peak\" \
	  && $(MESH_RUN) $(addprefix -MAKEFLAGS ,$(QUICK_OPT)) -GMESH_X=4 -GMESH_Y=4 -Mdir $(BUILD)/mesh4 -o tb_mesh \
	  > $(BUILD)/mesh4.log 2>&1 && $(BUILD)/mesh4/tb_mesh +verilator+seed+1 \$$peak \
	  && $(BUILD)/mesh4/tb_mesh +verilator+seed+1 +test=noise +ynk_flit_err=10000 +ynk_sb_err=10000 \$$peak \
	  && $(BUILD)/mesh4/tb_mesh +verilator+seed+1 +test=snoop_trim"

test-cfg:
	@rm -f $(COVER_DATA)/cfg.dat
	@$(SUITE) cfg -- bash -c "$(QUICK_SIM) $(COVER_FLAGS) -f dv/unit/cfg/tb_cfg.f dv/bind/ynk_cover_cfg.sv --top-module tb_cfg \
	  -Mdir $(BUILD)/cfg -o tb_cfg > $(BUILD)/cfg.log 2>&1 && $(BUILD)/cfg/tb_cfg $(call COVER_FILE,cfg)"

test-xni:
	@$(SUITE) xni -- bash -c "$(QUICK_SIM) -f dv/unit/xni/tb_xni.f --top-module tb_xni \
	  -Mdir $(BUILD)/xni -o tb_xni > $(BUILD)/xni.log 2>&1 && $(BUILD)/xni/tb_xni"

test-xni_small:
	@rm -f $(COVER_DATA)/xni_small.dat
	@$(SUITE) xni_small -- bash -c "$(QUICK_SIM) $(COVER_FLAGS) -f dv/unit/xni/tb_xni.f dv/bind/ynk_cover_xni.sv --top-module tb_xni \
	  -GXNI_ENTRIES=8 -GVC_DEPTH=2 -Mdir $(BUILD)/xni_small -o tb_xni > $(BUILD)/xni_small.log 2>&1 \
	  && $(BUILD)/xni_small/tb_xni $(call COVER_FILE,xni_small)"

# Both NIs at the reduced width of the layout: 64-bit data, 192-bit flits, 16-byte lines
test-xni_narrow:
	@$(SUITE) xni_narrow -- bash -c "$(QUICK_SIM) -f dv/unit/xni/tb_xni.f --top-module tb_xni \
	  -GXNI_ENTRIES=8 -GVC_DEPTH=2 -GDATA_WIDTH=64 -GFLIT_WIDTH=192 -Mdir $(BUILD)/xni_narrow -o tb_xni \
	  > $(BUILD)/xni_narrow.log 2>&1 && $(BUILD)/xni_narrow/tb_xni"

test-tni:
	@rm -f $(COVER_DATA)/tni.dat
	@$(SUITE) tni -- bash -c "$(QUICK_SIM) $(COVER_FLAGS) -f dv/unit/tni/ynk_tile_ni_tb.f dv/bind/ynk_cover_tni.sv dv/bind/ynk_cover_tni_axi.sv \
	  --top-module ynk_tile_ni_tb -Mdir $(BUILD)/tni -o tni_tb > $(BUILD)/tni.log 2>&1 && $(BUILD)/tni/tni_tb $(call COVER_FILE,tni)"

test-tni_axi:
	@rm -f $(COVER_DATA)/tni_axi*.dat
	@$(SUITE) tni_axi -- env BUILD_DIR=$(BUILD)/tni_axi COVER_DIR=$(COVER_DATA) \
	  VFLAGS="$(COVER_FLAGS) $(UNROLL) $(addprefix -MAKEFLAGS ,$(QUICK_OPT)) dv/bind/ynk_cover_tni_axi.sv" \
	  bash dv/unit/tni_axi/run.sh

# The broadcast unit's member count runs in Icarus Verilog, whose X values show an adder
# tree read outside its array, which Verilator folds back into the array
test-bcast:
	@$(SUITE) bcast -- bash -c "mkdir -p $(BUILD)/bcast && iverilog -g2005 $(INC) -s tb_bcast -o $(BUILD)/bcast/tb_bcast \
	  dv/unit/bcast/tb_bcast.v rtl/tni/ynk_tni_bcast.v > $(BUILD)/bcast.log 2>&1 && vvp -n $(BUILD)/bcast/tb_bcast"

test-tni_narrow:
	@$(SUITE) tni_narrow -- bash -c "$(QUICK_SIM) -f dv/unit/tni/ynk_tile_ni_tb.f -DTB_DATA_WIDTH=64 -DTB_FLIT_WIDTH=192 \
	  --top-module ynk_tile_ni_tb -Mdir $(BUILD)/tni_narrow -o tni_tb > $(BUILD)/tni_narrow.log 2>&1 \
	  && $(BUILD)/tni_narrow/tni_tb"

test-tni_axi_narrow:
	@$(SUITE) tni_axi_narrow -- env BUILD_DIR=$(BUILD)/tni_axi_narrow BUILDS=8narrow \
	  VFLAGS="$(UNROLL) $(addprefix -MAKEFLAGS ,$(QUICK_OPT))" bash dv/unit/tni_axi/run.sh

# Top-level testbench on the 2x2 mesh; test-full runs it on the 8x8 mesh. Its C++ is
# compiled at -O1 rather than the default -Os, which both compiles and runs faster here.
TOP_OPT := OPT_FAST=-O1 OPT_GLOBAL=-O1

test-top:
	@rm -f $(COVER_DATA)/top_*.dat
	@$(SUITE) top -- env MESH_X=2 MESH_Y=2 JOBS=$(VJOBS) BUILD=$(BUILD)/tb_2x2 COVER_DIR=$(COVER_DATA) \
	  MAKE_VARS="$(TOP_OPT)" VFLAGS="$(COVER_FLAGS)" bash dv/tb/run.sh

# The 2x2 links carry about 2,000 flits each in the window, so they get one bit error per 2,000.
# The two tests run for under a minute at -O0, so this build is compiled at -O0.
test-top_noise:
	@$(SUITE) top_noise -- env MESH_X=2 MESH_Y=2 KNOWN_SUITE=top_noise NOISE=1 NOISE_PERIOD=2000 JOBS=$(VJOBS) \
	  MAKE_VARS="$(QUICK_OPT)" BUILD=$(BUILD)/tb_2x2_noise bash dv/tb/run.sh uniform_noise reset_split

# Full-size runs, outside CI because the 8x8 builds take tens of minutes. The 8x8 tests run
# TJOBS at a time, and the reconfiguration tests need about an hour each of simulation there.
TJOBS           ?= 4
TEST_TIMEOUT_8X8 ?= 7200
# The parts run one after another, and the summary gives the verdict of all three
test-full:
	-@$(MAKE) --no-print-directory test-full-mesh
	-@$(MAKE) --no-print-directory test-full-top
	-@$(MAKE) --no-print-directory test-full-noise
	@$(PYTHON) dv/test_summary.py mesh8 top8 top8_noise

test-full-mesh:
	@$(SUITE) mesh8 -- bash -c "peak=\$$($(MESH_PEAK) 8x8) && echo \"busiest channel \$$peak\" \
	  && $(MESH_RUN) -Mdir $(BUILD)/mesh8 -o tb_mesh > $(BUILD)/mesh8.log 2>&1 \
	  && $(BUILD)/mesh8/tb_mesh +verilator+seed+1 \$$peak \
	  && $(BUILD)/mesh8/tb_mesh +verilator+seed+1 +test=noise +ynk_flit_err=10000 +ynk_sb_err=10000 \$$peak"

test-full-top:
	@$(SUITE) top8 -- env MESH_X=8 MESH_Y=8 KNOWN_SUITE=top8 JOBS=$(VJOBS) TEST_JOBS=$(TJOBS) \
	  TEST_TIMEOUT=$(TEST_TIMEOUT_8X8) BUILD=$(BUILD)/tb_8x8 \
	  bash dv/tb/run.sh

test-full-noise:
	@$(SUITE) top8_noise -- env MESH_X=8 MESH_Y=8 KNOWN_SUITE=top8_noise NOISE=1 JOBS=$(VJOBS) TEST_JOBS=2 \
	  TEST_TIMEOUT=$(TEST_TIMEOUT_8X8) \
	  BUILD=$(BUILD)/tb_8x8_noise bash dv/tb/run.sh uniform_noise reset_split

# Every named shape, 1,000 random partitionings and 100 of them with every single fault,
# outside CI because it takes 30 to 45 minutes with two processes
sweep:
	@$(PYTHON) dv/config/ynk_sweep.py --jobs $(VJOBS)

# Line, branch and cover-point coverage of the RTL, merged from the data of the test suites
coverage: $(addprefix test-,$(COVER_SUITES))
	@BUILD=$(BUILD)/coverage bash dv/coverage/run.sh $(COVER_SUITES)

# Bounded proofs, two tasks at a time
formal:
	@$(SUITE) formal -- bash dv/formal/run.sh

# Planted faults, each against the unit test that must catch it
mutants:
	$(PYTHON) dv/mutants/run.py

# Protocol models, outside CI
model:
	bash dv/murphi/run.sh

clean:
	rm -rf $(BUILD)

include syn/Makefile.inc
