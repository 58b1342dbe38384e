# Hollyhock-ATTN build and test targets. Tool commands are in tools/tools.mk.

include tools/tools.mk

TOP := hh_top
RTL_F := rtl/hh_top.f
MACRO_MODELS := dv/models/fakeram7_64x256.v
BUILD := build
PYTHON ?= python3
JOBS ?= $(shell nproc)
ONLY ?=

.PHONY: all ci lint lint-verilator lint-slang elab test test-model accuracy mutants model synth synth-unit clean \
  pnr pnr-synth pnr-flow pnr-check pnr-equiv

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
# Waived survivors, both equivalent:
# M15 sets a done report's valid flop to 1 in reset. It is read only together
#     with busy_q of its tag, which resets to 0, and the equivalence checker
#     finds no other partition that differs.
# M24 runs the abort-vector loop one index past the last tag. The equivalence
#     checker proves every partition equal but the loop variable itself.
# Known survivors, listed in the README: M05, M25 and M31 look equivalent but
# are not proved, M09 and M11 need a test.
MUTANT_WAIVED ?= M15 M24
MUTANT_KNOWN ?= M05 M09 M11 M25 M31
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

# LAYOUT (outside CI)
# The whole engine is placed and routed at one row and 32 lanes, the smallest
# size that keeps every reorder-buffer macro.
PNR_TOP ?= hh_top
PNR_PARAMS ?= NUM_ROWS=1 DOT_WIDTH=32
PNR_NAME ?= hh_top_r1_d32
PNR_DIR := $(abspath $(BUILD)/pnr/$(PNR_NAME))
PNR_FLOW_DIRS := results reports logs
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_NAME)/base
PNR_REPORTS := $(PNR_DIR)/reports/asap7/$(PNR_NAME)/base
PNR_LOGS := $(PNR_DIR)/logs/asap7/$(PNR_NAME)/base

# pnr-check and pnr-equiv read the last flow run. Both run even if one fails.
pnr: pnr-flow
	status=0; \
	  $(MAKE) pnr-check || status=1; \
	  $(MAKE) pnr-equiv || status=1; \
	  exit $$status

pnr-synth:
	rm -rf $(PNR_DIR)/synth
	mkdir -p $(PNR_DIR)/synth
	$(SYNTH_CMD) --top $(PNR_TOP) $(foreach p,$(PNR_PARAMS),-G $(p)) $(PNR_SYNTH_FLAGS) \
	  --sdc syn/pnr/hh_top.sdc --stages $(PNR_DIR)/synth/stages -f $(RTL_F) \
	  -o $(PNR_DIR)/synth/netlist.v --stat $(PNR_DIR)/synth/cells.txt \
	  > $(PNR_DIR)/synth/synth.log 2>&1; \
	  status=$$?; tail -n 20 $(PNR_DIR)/synth/synth.log; exit $$status

pnr-flow: pnr-synth
	rm -rf $(addprefix $(PNR_DIR)/,$(PNR_FLOW_DIRS) objects)
	$(PNR_FLOW_CMD) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_DIR) \
	  PNR_TOP=$(PNR_TOP) PNR_NAME=$(PNR_NAME) PNR_NETLIST=$(PNR_DIR)/synth/netlist.v \
	  > $(PNR_DIR)/flow.log 2>&1; \
	  status=$$?; tail -n 40 $(PNR_DIR)/flow.log; exit $$status

pnr-check:
	$(PYTHON) scripts/pnr_check.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS) --corners WC BC

pnr-equiv:
	$(EQUIV_CMD) $(PNR_DIR)/equiv $(PNR_TOP) $(PNR_RESULTS)/6_final.v $(PNR_DIR)/synth/stages \
	  $(RTL_F) $(foreach p,$(PNR_PARAMS),-G $(p))

include Makefile.cov
