# ============================================================================
# Makefile : Julier-VPU build, lint and test entry points
# ============================================================================

BUILD     ?= build
BUILDS    := jv_array_4x4 jv_array_2x2
TEST_ARGS ?=
MUTANT_ARGS ?=

.PHONY: all lint test coverage elab formal model mutants synth unit-model pnr pnr-report gls \
        gls-array clean \
        $(addprefix elab-,$(ELAB_RUNS))

all: lint elab test

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build, slang on benches
# ----------------------------------------------------------------------------
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint verilator $$b"; \
	  verilator --lint-only -Wall --top-module jv_array rtl/lint.vlt -f rtl/$$b.f; \
	  echo "lint slang $$b"; \
	  slang -q --error-limit 20 --top jv_array -f rtl/$$b.f; \
	done
	dv/bin/lint_benches

# ----------------------------------------------------------------------------
# Elaboration: Yosys finds no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
# Each node class is checked flat with its tile, the 4x4 array level with
# its nodes as boxes, and the 2x2 build flat. The node inputs below are the
# only ones with a combinational path to a node output; the array level
# checks that none of them is driven combinationally from a node output.
ELAB_PORTS := tile_ctrl.iso tile_ctrl.rst tile_ctrl.clk_en \
              sys_req_o.credit sys_rsp_o.credit sync_req_o.credit
ELAB_RUNS  := node_system node_sync node_plain array_4x4 jv_array_2x2

elab: $(addprefix elab-,$(ELAB_RUNS))

elab-node_system elab-node_sync elab-node_plain: elab-node_%:
	@mkdir -p $(BUILD)/elab
	syn/elab.sh rtl/jv_array_4x4.f jv_node $(BUILD)/elab/node_$*.log \
	  $(if $(filter system,$*),HAS_SYS=1) $(if $(filter sync,$*),HAS_SYNC=1) \
	  --ports "$(ELAB_PORTS)"

elab-array_4x4:
	@mkdir -p $(BUILD)/elab
	syn/elab.sh syn/array_level.f jv_array $(BUILD)/elab/array_4x4.log \
	  --box jv_node --cones "$(ELAB_PORTS)"

elab-jv_array_2x2:
	@mkdir -p $(BUILD)/elab
	syn/elab.sh rtl/jv_array_2x2.f jv_array $(BUILD)/elab/jv_array_2x2.log

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------
test:
	dv/bin/run_tests --build $(BUILD)/sim $(TEST_ARGS)

# ----------------------------------------------------------------------------
# Coverage of the tests that passed in the last make test
# ----------------------------------------------------------------------------
coverage:
	dv/bin/coverage_report $(BUILD)/sim $(BUILD)/coverage

# ----------------------------------------------------------------------------
# SymbiYosys proofs at small sizes
# ----------------------------------------------------------------------------
formal:
	dv/bin/run_formal $(BUILD)/formal

# ----------------------------------------------------------------------------
# Protocol models, outside CI
# ----------------------------------------------------------------------------
model:
	dv/bin/run_murphi $(BUILD)/murphi

# ----------------------------------------------------------------------------
# Deliberate test bugs, one per table row
# ----------------------------------------------------------------------------
mutants:
	dv/bin/mutants_run dv/mutants/mutants.tsv $(BUILD)/mutants $(MUTANT_ARGS)

# ----------------------------------------------------------------------------
# ASAP7 synthesis and layout, outside CI
# ----------------------------------------------------------------------------
# TOP, FILELIST and PARAMS pick one block, e.g.
# make synth TOP=jv_core FILELIST=rtl/core/core.f
# unit-model writes the model of one unit of the tile, and MODELS names
# the models that stand in for the units in a tile run, e.g.
# make unit-model UNIT=jv_vlane
# make synth TOP=jv_tile MODELS="build/models/jv_core.lib build/models/jv_vlane.lib ..."
TOP      ?= jv_array
FILELIST ?= rtl/jv_array_4x4.f
PARAMS   ?=
UNIT     ?= jv_vlane
MODELS   ?=

synth:
	MODELS="$(MODELS)" syn/run_flow.sh synth $(BUILD)/flow $(TOP) $(FILELIST) "$(PARAMS)"

unit-model:
	syn/unit_model.sh $(BUILD)/models $(UNIT)

pnr:
	syn/run_flow.sh pnr $(BUILD)/flow $(TOP) $(FILELIST) "$(PARAMS)"

# One sign-off row per block laid out under BUILD, e.g.
# make pnr-report PNR_TOPS="jv_sync jv_vxlane"
PNR_TOPS ?= $(TOP)

pnr-report:
	syn/pnr_report.py $(addprefix $(BUILD)/flow/,$(PNR_TOPS))

# ----------------------------------------------------------------------------
# Gate-level reset check of one synthesized unit, outside CI
# ----------------------------------------------------------------------------
# Reads the netlist that make synth left for TOP unless NETLIST names one.
# Two reset cycles are the fewest that jv_rst_sync gives a unit.
NETLIST      ?= $(BUILD)/flow/$(TOP)/results/asap7/$(TOP)/jv/1_2_yosys.v
RESET_CYCLES ?= 2

gls:
	syn/gls.sh '$(TOP)' $(NETLIST) $(BUILD)/gls/$(firstword $(subst $$, ,$(TOP))) $(RESET_CYCLES)

# ----------------------------------------------------------------------------
# One 2x2 array test with a unit as its netlist, outside CI
# ----------------------------------------------------------------------------
# The partition controller and the sync unit are synthesized inside the 2x2
# array top, so that their interface ports take the widths of the array. The
# controller's own logic is too small to keep its module unless named, e.g.
# make gls-array UNIT=jv_sync TEST=sync_random
ARRAY_PARAMS  := MESH_COLS 2 MESH_ROWS 2
ARRAY_BOXES   := jv_node jv_sys_port
ARRAY_KEEP    := jv_part_ctrl
ARRAY_NETLIST  = $(BUILD)/array_units/jv_array/results/asap7/jv_array/jv/1_2_yosys.v

gls-array:
	BLACKBOXES="$(ARRAY_BOXES)" KEEP_MODULES="$(ARRAY_KEEP)" syn/run_flow.sh synth \
	  $(BUILD)/array_units jv_array \
	  syn/array_level.f "$(ARRAY_PARAMS)"
	syn/gls_array.sh $(UNIT) $(ARRAY_NETLIST) $(TEST) $(BUILD)/gls_array/$(UNIT) "$(ARRAY_PARAMS)"

clean:
	rm -rf $(BUILD)
