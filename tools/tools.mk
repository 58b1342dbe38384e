# Commands of the team's tools. Every other file speaks of the simulator,
# synthesis, the router and the equivalence checker, and takes them from here.

# Simulator. The test runner replaces {seed}, {top} and {objdir} in SIM_RUN_ARGS.
# Each run builds and simulates on one thread, because the runner already fills
# the cores with runs, and a second thread per run cost about 40 % more CPU time.
# Runs of one top and file set keep their build in {objdir}, a folder of the
# runner's build folder, and a run checks its sources against it.
SIM_CMD ?= poppy sim
SIM_ARGS := --top {top} --seed {seed} -initreg random:{seed} --threads 1 --build-threads 1
SIM_RUN_ARGS ?= $(SIM_ARGS) --cache {objdir}

# A mutant's copy of the tree builds once, so it keeps no build, and its run ends
# at the first error, because one error kills the mutant.
MUTANT_SIM_RUN_ARGS ?= $(SIM_ARGS) --stop-after-errors 1

# Elaboration checks: no latch, loop, undriven or multiply driven net.
# $(call ELAB_RUN,top,behavioural models of our own,file list)
ELAB_CMD ?= gatesyn lint --rules chip --no-latches
ELAB_RUN = $(ELAB_CMD) --top $(1) --ours $(2) -f $(3)

SYNTH_CMD ?= gatesyn
SYNTH_THREADS ?= 8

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
  --same-polarity --threads $(SYNTH_THREADS) --blackbox fakeram7_64x256

# $(call SYNTH_RUN,top,flags,sdc,file list,output folder): netlist.v and cells.txt
SYNTH_RUN = $(SYNTH_CMD) --top $(1) $(2) --sdc $(3) -f $(4) -o $(5)/netlist.v --stat $(5)/cells.txt

# Gate-level runs of the synthesized engine. The kit's cell models run without
# their specify blocks, and without -initreg every flop and RAM word starts at X.
ASAP7_CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := $(wildcard $(ASAP7_CELL_MODELS)/asap7sc7p5t_*_RVT_TT_*.v)
GATE_SIM_THREADS ?= 2
GATE_SIM_RUN_ARGS ?= --top {top} --seed {seed} -nospecify --timescale 1ns/10ps \
  --threads $(GATE_SIM_THREADS)

# The engine is too large to build flat in the memory of this machine, so its
# run builds the output lane once and places it 1,024 times. It then cannot
# time the paths across the lane's borders, and above 4 million cells it times
# by its estimate alone, without the timing of the whole with longer wires.
# make synth also builds these units flat: hh_out_row covers the lane's
# borders, and hh_score and hh_rope are the largest units that the engine's run
# builds flat.
# The engine is built at effort 3, because at the default effort its slack moved
# between -12 and +2 ps on equivalent builds.
SYNTH_TOP_FLAGS := --keep hh_out_lane --keep-ports --effort 3
SYNTH_FLAT_UNITS := hh_out_row hh_score hh_rope

# Fails on a missed or relaxed clock, a period other than the SDC's, and a
# result note it cannot read.
SYNTH_CHECK ?= python3 tools/synth_check.py

# Layout synthesis keeps the modules of PNR_KEEP (set in the Makefile) with the
# ports of their text, each built in place with the timing of the whole engine,
# so that each one and the top's own logic are proved apart.
PNR_THREADS ?= 4
PNR_KEEP_FLAGS = $(foreach module,$(PNR_KEEP),--keep $(module)) $(if $(PNR_KEEP),--in-place)
PNR_SYNTH_FLAGS = $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --same-polarity --provable --threads $(PNR_THREADS) --blackbox fakeram7_64x256 $(PNR_KEEP_FLAGS)

# $(call PNR_SYNTH_RUN,top,parameters NAME=VALUE,sdc,file list,output folder):
# netlist.v and cells.txt
PNR_SYNTH_RUN = $(SYNTH_CMD) --top $(1) $(foreach p,$(2),-G $(p)) $(PNR_SYNTH_FLAGS) --sdc $(3) \
  -f $(4) -o $(5)/netlist.v --stat $(5)/cells.txt

# The stock OpenROAD-flow-scripts flow with the router's own executable.
PNR_FLOW_CMD ?= $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v laypnr) \
  NUM_CORES=$(PNR_THREADS)

# Equivalence of the layout's netlists with each other and with the RTL, proved
# or failed.
EQUIV_CMD ?= tools/equiv.sh

# Tools of this file that make ci calls. make tools-check fails when one is missing.
REQUIRED_TOOLS := $(firstword $(SIM_CMD)) $(firstword $(ELAB_CMD))
