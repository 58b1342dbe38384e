# Hollyhock-ATTN build and test targets. Tool commands are in tools/tools.mk.

include tools/tools.mk

TOP := hh_top
RTL_F := rtl/hh_top.f
MACRO_MODELS := dv/models/fakeram7_64x256.v
BUILD := build
SEED ?= 1
PYTHON ?= python3
JOBS ?= $(shell nproc)
ONLY ?=

.PHONY: all ci lint lint-verilator lint-slang elab test test-model accuracy mutants model synth synth-unit clean

all: ci

ci: lint elab test-model test accuracy coverage formal mutants

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(RTL_F) $(MACRO_MODELS)

lint-slang:
	slang --top $(TOP) -f $(RTL_F) $(MACRO_MODELS)

# ELABORATION
# Latches, combinational loops, undriven and multiply driven nets are refused.
elab:
	$(ELAB_CMD) --top $(TOP) --ours $(MACRO_MODELS) -f $(RTL_F)

# TESTS
test:
	$(PYTHON) dv/run_tests.py --sim-cmd "$(SIM_CMD)" --sim-run-args "$(SIM_RUN_ARGS)" \
	  --build $(BUILD)/test --jobs $(JOBS) --only "$(ONLY)"

# REFERENCE MODEL SELF-CHECKS
test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

# ACCURACY
# The model is bit-exact with the RTL, so its sweep against float64 NumPy and
# the onnxruntime graph measures the engine's FP32 result and BF16 output.
accuracy:
	$(PYTHON) dv/model/accuracy.py

# MUTANTS
# Deliberate one-line test bugs from dv/mutants/mutants.tsv, each applied to a
# copy of the tree and run against the test that catches it.
# Waived survivors:
# M09 lets a job end leave hh_kvf in the cycle of its own fault report, which
#     still reaches hh_cmd long before the job's done report.
# M25 changes the reset value of a read-out field that is only read while
#     out_valid_q is set, which resets to 0; hh_out is too large for an
#     equivalence run.
# Known survivor, listed in the README: M11.
MUTANT_WAIVED ?= M09 M25
MUTANT_KNOWN ?= M11
mutants:
	$(PYTHON) scripts/mutants.py run --sim-cmd "$(SIM_CMD)" --sim-run-args "$(SIM_RUN_ARGS)" \
	  --build $(BUILD)/mutants --jobs $(JOBS) --waived $(MUTANT_WAIVED) --known $(MUTANT_KNOWN)

# PROTOCOL MODEL (outside CI)
model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)

# SYNTHESIS (outside CI)
# make synth-unit UNIT=hh_wgt synthesizes one module at the slow corner and
# prints its timing note; make synth does the whole engine.
UNIT ?= hh_top
synth-unit:
	mkdir -p $(BUILD)/synth/$(UNIT)
	$(SYNTH_CMD) --top $(UNIT) $(SYNTH_FLAGS) --sdc syn/unit.sdc \
	  -f $(RTL_F) -o $(BUILD)/synth/$(UNIT)/netlist.v --stat $(BUILD)/synth/$(UNIT)/cells.txt \
	  2>&1 | tee $(BUILD)/synth/$(UNIT)/synth.log

synth:
	mkdir -p $(BUILD)/synth/hh_top
	$(SYNTH_CMD) --top hh_top $(SYNTH_FLAGS) --sdc syn/hh_top.sdc \
	  -f $(RTL_F) -o $(BUILD)/synth/hh_top/netlist.v --stat $(BUILD)/synth/hh_top/cells.txt \
	  2>&1 | tee $(BUILD)/synth/hh_top/synth.log

include Makefile.cov
