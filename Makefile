# Hollyhock-ATTN build and test targets. Tool commands are in tools/tools.mk.

include tools/tools.mk

TOP := hh_top
RTL_F := rtl/hh_top.f
MACRO_MODELS := dv/models/fakeram7_64x256.v
BUILD := build
PYTHON ?= python3
JOBS ?= $(shell nproc)
ONLY ?=
SEEDS_PER_TEST ?= 0

.PHONY: all ci tools-check lint lint-verilator lint-slang elab test test-model accuracy mutants model synth synth-unit \
  gate gate-reset gate-decode pnr pnr-synth pnr-flow pnr-check pnr-equiv-route pnr-equiv-units pnr-equiv-unit pnr-equiv \
  soak perf-pages clean

all: ci

# Each target runs in turn, and its wall and CPU time are printed so that the CI
# log shows where the run spends it. CI runs the first seed of every test, which
# for the throughput tests is the seed of the README's results table. make test
# and make ci CI_SEEDS_PER_TEST=0 run every seed of the list.
# The targets of CI_BACKGROUND need nothing that the others make, so they start
# at once beside them and take the cores that lint and the ends of the runs
# leave idle. The output of each is printed when it ends. A target written as
# TARGET:OTHER in CI_TARGETS waits for OTHER of CI_BACKGROUND before it starts.
CI_BACKGROUND := coverage-build formal
CI_TARGETS := lint elab test-model test accuracy coverage:coverage-build mutants
CI_SEEDS_PER_TEST ?= 1
ci: SHELL := /bin/bash
ci:
	@mkdir -p $(BUILD)/ci; \
	cpu() { awk 'END { split($$1, user, /[ms]/); split($$2, kernel, /[ms]/); \
	  printf "%.0f", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' $$1; }; \
	step() { start=$$(date +%s); verdict=failed; \
	  $(MAKE) --no-print-directory $$1 SEEDS_PER_TEST=$(CI_SEEDS_PER_TEST) && verdict=passed; \
	  times > $(BUILD)/ci/$$1.times; \
	  echo "ci: $$1 $$verdict in $$(( $$(date +%s) - start )) s," \
	    "$$(cpu $(BUILD)/ci/$$1.times) s of CPU time"; \
	  test $$verdict = passed; }; \
	ci_start=$$(date +%s); status=0; declare -A background; \
	for target in $(CI_BACKGROUND); do \
	  (step $$target) > $(BUILD)/ci/$$target.log 2>&1 & background[$$target]=$$!; \
	done; \
	finish() { wait $${background[$$1]} || status=1; cat $(BUILD)/ci/$$1.log; unset "background[$$1]"; }; \
	for item in $(CI_TARGETS); do \
	  target=$${item%%:*}; \
	  if [ "$$target" != "$$item" ]; then finish $${item#*:}; fi; \
	  [ $$status -eq 0 ] && (step $$target) || { status=1; break; }; \
	done; \
	for target in "$${!background[@]}"; do finish $$target; done; \
	times > $(BUILD)/ci/ci.times; \
	if [ $$status -ne 0 ]; then echo "ci: failed after $$(( $$(date +%s) - ci_start )) s"; exit 1; fi; \
	echo "ci: every target passed in $$(( $$(date +%s) - ci_start )) s," \
	  "$$(cpu $(BUILD)/ci/ci.times) s of CPU time"

# TOOLS CHECK
CI_TOOLS := $(REQUIRED_TOOLS) verilator verilator_coverage slang sby eqy
tools-check:
	@status=0; \
	for tool in $(CI_TOOLS); do \
	  if ! command -v $$tool >/dev/null 2>&1; then \
	    echo "tools-check: $$tool is not installed" >&2; status=1; \
	  fi; \
	done; \
	exit $$status

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(RTL_F) $(MACRO_MODELS)

lint-slang:
	slang --top $(TOP) -f $(RTL_F) $(MACRO_MODELS)

# ELABORATION
# Latches, combinational loops, undriven and multiply driven nets are refused.
elab:
	$(call ELAB_RUN,$(TOP),$(MACRO_MODELS),$(RTL_F))

# TESTS
# The longest runs start first, so that none of them is left running alone at the
# end. perf_prefill, perf_tree_g8, the three prefills with a soft cap or ALiBi
# and ring_index_wrap took two to five minutes of CPU time each, and the other
# perf tests up to one minute.
TEST_FIRST ?= ^perf_prefill$$ ^perf_tree_g8$$ ^perf_softcap_prefill$$ ^perf_alibi_prefill$$ \
  ^perf_rope_softcap_prefill$$ ^ring_index_wrap$$ ^perf_
test:
	$(PYTHON) dv/run_tests.py --sim-cmd "$(SIM_CMD)" --sim-run-args "$(SIM_RUN_ARGS)" \
	  --build $(BUILD)/test --jobs $(JOBS) --only "$(ONLY)" --seeds-per-test $(SEEDS_PER_TEST) \
	  --first $(foreach pattern,$(TEST_FIRST),'$(pattern)')

# REFERENCE MODEL SELF-CHECKS
test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

# ACCURACY
# The model is bit-exact with the RTL, so its sweep against float64 NumPy and
# the onnxruntime graph measures the engine's FP32 result and BF16 output.
accuracy:
	$(PYTHON) dv/model/accuracy.py --full-domain --jobs $(JOBS)

# MUTANTS
# Deliberate one-line test bugs from dv/mutants/mutants.tsv, each applied to a
# copy of the tree and run against the test that catches it, on as many of its
# seeds as SEEDS_PER_TEST gives (CI takes the first).
# Rows proved equivalent (dv/mutants/eqy, dv/mutants/miter) are proved again
# instead of run.
# Waived survivors:
# M15 sets a done report's valid flop to 1 in reset. It is read only together
#     with busy_q of its tag, which resets to 0, and the equivalence checker
#     finds no other partition that differs.
# M09 makes hh_kvf's gate hold a JOB_END while a fault of another tag is
#     reported, and not while its own is. A job's own report still comes
#     first, because its JOB_END also waits for out_release of the pass that
#     read the faulting beat. What remains is a JOB_END held one cycle by
#     another job's report, which changes no order, code or result, so no
#     test can see it. It is not equivalent, because that cycle differs.
MUTANT_WAIVED ?= M15 M09
MUTANT_KNOWN ?=
mutants:
	$(PYTHON) scripts/mutants.py run --sim-cmd "$(SIM_CMD)" --sim-run-args "$(MUTANT_SIM_RUN_ARGS)" \
	  --build $(BUILD)/mutants --jobs $(JOBS) --seeds-per-test $(SEEDS_PER_TEST) \
	  --waived $(MUTANT_WAIVED) --known $(MUTANT_KNOWN)

# PROTOCOL MODEL (outside CI)
model:
	$(MAKE) -C model

# SEED SOAK (outside CI)
# The tests named in dv/tests/soak.txt run with their own options on every seed
# of SOAK_SEEDS (for example 101-140 or 7,9,200-210), and ONLY narrows them. A
# name that the test list lacks, or a selection left empty, fails the target
# before any run.
SOAK_SEEDS ?= 101-140
SOAK_LIST := dv/tests/soak.txt
SOAK_BUILD := $(BUILD)/soak
soak:
	mkdir -p $(SOAK_BUILD)
	awk -v seeds='$(SOAK_SEEDS)' -v only='$(ONLY)' ' \
	  /^[ \t]*(#|$$)/ { next } \
	  FILENAME == ARGV[1] { order[++count] = $$1; next } \
	  { $$3 = seeds; row[$$1] = $$0 } \
	  END { \
	    for (i = 1; i <= count; i++) { \
	      if (!(order[i] in row)) { print "soak: no test " order[i]; exit 1 } \
	      if (order[i] ~ only) { print row[order[i]] > "$(SOAK_BUILD)/tests.txt"; runs++ } \
	    } \
	    if (!runs) { print "soak: no test selected"; exit 1 } \
	  }' $(SOAK_LIST) dv/tests/tests.txt
	$(PYTHON) dv/run_tests.py --sim-cmd "$(SIM_CMD)" --sim-run-args "$(SIM_RUN_ARGS)" \
	  --tests $(SOAK_BUILD)/tests.txt --build $(SOAK_BUILD) --jobs $(JOBS)

# THROUGHPUT AT THE OTHER PAGE SIZES (outside CI)
# The throughput rows of the test list at the page sizes that the list does not
# run them at (dv/tests/perf_pages.txt), each held to its floor. ONLY narrows them.
perf-pages:
	$(PYTHON) dv/run_tests.py --sim-cmd "$(SIM_CMD)" --sim-run-args "$(SIM_RUN_ARGS)" \
	  --tests dv/tests/perf_pages.txt --build $(BUILD)/perf_pages --jobs $(JOBS) --only "$(ONLY)" \
	  --first prefill tree_g8

clean:
	rm -rf $(BUILD)

# SYNTHESIS (outside CI)
# make synth-unit UNIT=hh_wgt synthesizes one module at the slow corner, prints
# its timing note and fails unless the clock is met. make synth does the whole
# engine against its own port constraints, together with the flat builds that
# time what the engine's run leaves out (see tools/README.rst). The log is
# printed after the run so that a failing run still fails the target.
UNIT ?= hh_top
UNIT_SDC ?= syn/unit.sdc
UNIT_FLAGS ?=
UNIT_CHECK_ARGS ?=
SYNTH_LOG = $(BUILD)/synth/$(UNIT)/synth.log
synth-unit:
	mkdir -p $(BUILD)/synth/$(UNIT)
	$(call SYNTH_RUN,$(UNIT),$(SYNTH_FLAGS) $(UNIT_FLAGS),$(UNIT_SDC),$(RTL_F),$(BUILD)/synth/$(UNIT)) \
	  > $(SYNTH_LOG) 2>&1; \
	  status=$$?; cat $(SYNTH_LOG); exit $$status
	$(SYNTH_CHECK) $(SYNTH_LOG) --sdc $(UNIT_SDC) $(UNIT_CHECK_ARGS)

synth:
	status=0; \
	$(MAKE) synth-unit UNIT=hh_top UNIT_SDC=syn/hh_top.sdc UNIT_FLAGS="$(SYNTH_TOP_FLAGS)" \
	  UNIT_CHECK_ARGS="--borders-timed-by $(SYNTH_FLAT_UNITS)" || status=1; \
	for unit in $(SYNTH_FLAT_UNITS); do \
	  $(MAKE) synth-unit UNIT=$$unit || status=1; \
	done; \
	exit $$status

# GATE-LEVEL RUNS (outside CI)
# make gate synthesizes the engine unless its netlist is newer than the RTL, then
# runs the reset check and the short decode case on the netlist with the kit's
# cell models. Nothing but the SRAM macro keeps a behavioural model.
GATE_NETLIST := $(BUILD)/synth/hh_top/netlist.v
GATE_BUILD := $(BUILD)/gate
GATE_FILES := $(GATE_NETLIST) $(MACRO_MODELS) $(GATE_CELL_MODELS)
GATE_TIMEOUT ?= 7200
GATE_RTL := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.v rtl/include/*.vh) syn/hh_top.sdc

# The netlist is the engine run of make synth, with the output lane kept whole.
$(GATE_NETLIST): $(GATE_RTL)
	$(MAKE) synth

gate: gate-reset gate-decode

gate-reset: $(GATE_NETLIST)
	mkdir -p $(GATE_BUILD)/logs
	start=$$(date +%s); \
	  $(SIM_CMD) $(subst {top},tb_gate_reset,$(subst {seed},1,$(GATE_SIM_RUN_ARGS))) \
	  -f dv/gate/reset_tb.f $(GATE_FILES) > $(GATE_BUILD)/logs/reset.log 2>&1; \
	  status=$$?; grep -E '^RESULT|TB (PASS|FAIL)|[Ee]rror' $(GATE_BUILD)/logs/reset.log | head -40; \
	  echo "reset check: exit $$status, $$(( $$(date +%s) - start )) s"; \
	  test $$status -eq 0 && grep -q '^TB PASS' $(GATE_BUILD)/logs/reset.log

# The runner passes an empty test list, so the target also asks for the PASS line of the run.
gate-decode: $(GATE_NETLIST)
	result=$$($(PYTHON) dv/run_tests.py --sim-cmd "$(SIM_CMD)" --sim-run-args "$(GATE_SIM_RUN_ARGS)" \
	  --files "-f dv/gate/gate_tb.f $(GATE_FILES)" --tests dv/gate/tests.txt \
	  --build $(GATE_BUILD) --timeout $(GATE_TIMEOUT)); \
	  status=$$?; echo "$$result"; \
	  test $$status -eq 0 && echo "$$result" | grep -q '^PASS  gate_decode '

# LAYOUT (outside CI)
# The whole engine is placed and routed at one row and 32 lanes, the smallest
# size that keeps every reorder-buffer macro.
PNR_TOP ?= hh_top
PNR_PARAMS ?= NUM_ROWS=1 DOT_WIDTH=32
PNR_NAME ?= hh_top_r1_d32
# Synthesis keeps the borders of these modules, and each is proved apart. Every
# unit must be among them. PNR_UNITS names each folder of rtl/ whose top module
# is hh_<folder>, and the proofs fail before the first one starts when one of
# these units has no proof of its own. The reset synchronizer is kept because,
# inside the top's own proof, the checker finds no partner for its output
# register and would need its rule on reset pulses turned off. The lanes of
# hh_rope are kept inside it, because the proof of hh_rope as a whole gave no
# answer within an hour, and so are the two chunk decoders of hh_deq, because
# hh_deq with its FP4 fold gave none in half an hour.
PNR_KEEP ?= hh_rst_sync hh_cmd hh_seq hh_bt hh_kvf hh_deq hh_deq_chunk hh_rope hh_rope_lane hh_score \
  hh_logit hh_wgt hh_out hh_mrg
PNR_UNITS ?= $(filter-out $(PNR_TOP),$(foreach folder,$(sort $(notdir $(wildcard rtl/*))), \
  $(if $(wildcard rtl/$(folder)/hh_$(folder).v),hh_$(folder))))
PNR_DIR := $(abspath $(BUILD)/pnr/$(PNR_NAME))
PNR_FLOW_DIRS := results reports logs
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_NAME)/base
PNR_REPORTS := $(PNR_DIR)/reports/asap7/$(PNR_NAME)/base
PNR_LOGS := $(PNR_DIR)/logs/asap7/$(PNR_NAME)/base

# pnr-check and the proofs read the last flow run. Each runs even if the other
# fails.
pnr: pnr-flow
	status=0; \
	  $(MAKE) pnr-check || status=1; \
	  $(MAKE) pnr-equiv || status=1; \
	  exit $$status

pnr-synth:
	rm -rf $(PNR_DIR)/synth
	mkdir -p $(PNR_DIR)/synth
	$(call PNR_SYNTH_RUN,$(PNR_TOP),$(PNR_PARAMS),syn/pnr/hh_top.sdc,$(RTL_F),$(PNR_DIR)/synth) \
	  > $(PNR_DIR)/synth/synth.log 2>&1; \
	  status=$$?; tail -n 20 $(PNR_DIR)/synth/synth.log; exit $$status

pnr-flow: pnr-synth
	rm -rf $(addprefix $(PNR_DIR)/,$(PNR_FLOW_DIRS) objects)
	$(PNR_FLOW_CMD) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_DIR) \
	  PNR_TOP=$(PNR_TOP) PNR_NAME=$(PNR_NAME) PNR_NETLIST=$(PNR_DIR)/synth/netlist.v \
	  > $(PNR_DIR)/flow.log 2>&1; \
	  status=$$?; tail -n 40 $(PNR_DIR)/flow.log; exit $$status

# 64 reorder-buffer macros, 8 for the two scale rings and 4 for the merge unit's
# row buffer at the default PNR_PARAMS. A macro that synthesis drops for unread
# outputs fails the check.
PNR_MACROS ?= 76
pnr-check:
	$(PYTHON) scripts/pnr_check.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS) --corners WC BC \
	  --macros $(PNR_MACROS)

# The routed netlist against the netlist that the flow was given
pnr-equiv-route:
	$(EQUIV_CMD) --netlist $(PNR_DIR)/equiv_route $(PNR_TOP) $(PNR_RESULTS)/6_final.v \
	  $(PNR_DIR)/synth/netlist.v

# The synthesized netlist against the RTL, one kept module at a time, with the
# kept modules below it as black boxes. make pnr-equiv-unit PNR_UNIT=u_kvf runs
# the proof of one instance path (u_rope/g_lane[3].u_lane below a kept module),
# or every proof of one module by its name (hh_rope_lane, or the top). Each unit
# has a folder of its own, so that two can run at once.
PNR_UNIT ?= $(PNR_TOP)
pnr-equiv-units:
	$(EQUIV_CMD) --kept $(PNR_DIR)/equiv $(PNR_TOP) $(PNR_DIR)/synth/netlist.v $(RTL_F) \
	  "$(PNR_PARAMS)" "$(PNR_KEEP)" "$(PNR_UNITS)"

pnr-equiv-unit:
	$(EQUIV_CMD) --kept $(PNR_DIR)/equiv_unit/$(subst /,.,$(subst [,_,$(subst ],_,$(PNR_UNIT)))) \
	  $(PNR_TOP) $(PNR_DIR)/synth/netlist.v $(RTL_F) "$(PNR_PARAMS)" "$(PNR_KEEP)" "$(PNR_UNITS)" \
	  --only '$(PNR_UNIT)'

# Together the two prove the routed netlist equal to the RTL.
pnr-equiv:
	status=0; \
	  $(MAKE) pnr-equiv-route || status=1; \
	  $(MAKE) pnr-equiv-units || status=1; \
	  exit $$status

include Makefile.cov
