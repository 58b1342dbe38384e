# Commands of the team's tools. Every other file speaks of the simulator,
# synthesis, the router and the equivalence checker, and takes them from here.

# Simulator. The test runner replaces {seed} and {top} in SIM_RUN_ARGS.
SIM_CMD ?= poppy sim
SIM_RUN_ARGS ?= --top {top} --seed {seed} -initreg random:{seed}

# Elaboration checks: no latch, loop, undriven or multiply driven net.
ELAB_CMD ?= gatesyn lint --rules chip --no-latches

SYNTH_CMD ?= gatesyn

# Synthesis against the slow corner of the ASAP7 RVT cells, as the layout flow
# uses them, with the SRAM macro's timing model.
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/fakeram7_64x256.lib
SYNTH_FLAGS := $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --same-polarity --threads 8 --blackbox fakeram7_64x256

# Layout synthesis keeps its inner stages, which guide the equivalence checker.
PNR_THREADS ?= 4
PNR_SYNTH_FLAGS := $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --same-polarity --provable --threads $(PNR_THREADS) --blackbox fakeram7_64x256

# The stock OpenROAD-flow-scripts flow with the router's own executable.
PNR_FLOW_CMD ?= $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v laypnr) \
  NUM_CORES=$(PNR_THREADS)

# Equivalence of a routed netlist with its RTL, proved or failed.
EQUIV_CMD ?= tools/equiv.sh
