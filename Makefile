# Hollyhock-ATTN build and test targets. Tool commands are in tools/tools.mk.

include tools/tools.mk

TOP := hh_top
RTL_F := rtl/hh_top.f
MACRO_MODELS := dv/models/fakeram7_64x256.v
BUILD := build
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
# Rows proved equivalent (dv/mutants/eqy) are proved again instead of run.
# Waived survivor:
# M15 sets a done report's valid flop to 1 in reset. It is read only together
#     with busy_q of its tag, which resets to 0, and the equivalence checker
#     finds no other partition that differs.
# Known survivors, listed in the README: M05 and M25 change a register only
# while the logic that reads it ignores it, but are not proved. For M25 eqy
# finds a difference only from a start state that no reset has reached. M09
# only moves a job end of hh_kvf by one cycle, which changes no order, code or
# result that a test checks.
MUTANT_WAIVED ?= M15
MUTANT_KNOWN ?= M05 M09 M25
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
# prints its timing note; make synth does the whole engine against its own
# port constraints. The log is printed after the run so that a failing run
# still fails the target.
UNIT ?= hh_top
UNIT_SDC ?= syn/unit.sdc
synth-unit:
	mkdir -p $(BUILD)/synth/$(UNIT)
	$(SYNTH_CMD) --top $(UNIT) $(SYNTH_FLAGS) --sdc $(UNIT_SDC) \
	  -f $(RTL_F) -o $(BUILD)/synth/$(UNIT)/netlist.v --stat $(BUILD)/synth/$(UNIT)/cells.txt \
	  > $(BUILD)/synth/$(UNIT)/synth.log 2>&1; \
	  status=$$?; cat $(BUILD)/synth/$(UNIT)/synth.log; exit $$status

synth:
	$(MAKE) synth-unit UNIT=hh_top UNIT_SDC=syn/hh_top.sdc

include Makefile.cov
