# ============================================================================
# Makefile : Julier-VPU build, lint and test entry points
# ============================================================================

BUILD     ?= build
BUILDS    := jv_array_4x4 jv_array_2x2
TEST_ARGS ?=

.PHONY: all lint test coverage elab formal model mutants synth pnr clean

all: lint elab test

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# ----------------------------------------------------------------------------
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint verilator $$b"; \
	  verilator --lint-only -Wall --top-module jv_array rtl/lint.vlt -f rtl/$$b.f; \
	  echo "lint slang $$b"; \
	  slang -q --error-limit 20 --top jv_array -f rtl/$$b.f; \
	done

# ----------------------------------------------------------------------------
# Elaboration: Yosys finds no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab:
	@set -e; mkdir -p $(BUILD)/elab; for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  syn/elab.sh rtl/$$b.f jv_array $(BUILD)/elab/$$b.log; \
	done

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
	dv/bin/run_formal --timeout 1800 $(BUILD)/formal

# ----------------------------------------------------------------------------
# Protocol models, outside CI
# ----------------------------------------------------------------------------
model:
	dv/bin/run_murphi $(BUILD)/murphi

# ----------------------------------------------------------------------------
# Deliberate test bugs, one per table row
# ----------------------------------------------------------------------------
mutants:
	dv/bin/mutants_run dv/mutants/mutants.tsv $(BUILD)/mutants

# ----------------------------------------------------------------------------
# ASAP7 synthesis and layout, outside CI
# ----------------------------------------------------------------------------
# TOP, FILELIST and PARAMS pick one block, e.g.
# make synth TOP=jv_core FILELIST=rtl/core/core.f
TOP      ?= jv_array
FILELIST ?= rtl/jv_array_4x4.f
PARAMS   ?=

synth:
	syn/run_flow.sh synth $(BUILD)/flow $(TOP) $(FILELIST) "$(PARAMS)"

pnr:
	syn/run_flow.sh pnr $(BUILD)/flow $(TOP) $(FILELIST) "$(PARAMS)"

clean:
	rm -rf $(BUILD)
