# Commands of the team's synthesis, layout, simulation and equivalence tools

# The team simulator: top, seed, then sources and plusargs
TEAM_SIM ?= $(abspath tools/team_sim.sh)
TEAM_SIM_RANDOM_STATE = --two-state=random:$(SEED) --two-state-module ppk_top
TEAM_SIM_FIRST_ERROR = --stop-after-errors 1
export TEAM_SIM

ELAB = gatesyn lint --rules chip --no-latches
ELAB_BLACKBOX = --blackbox fakeram7_256x256 --blackbox fakeram7_64x256 --blackbox fakeram7_128x64 \
                --blackbox fakeregfile_128x64 --blackbox fakeregfile_64x64
ELAB_MODELS = $(abspath $(wildcard syn/models/*.v))

SYNTH = gatesyn
SYNTH_JOBS ?= 2
# gatesyn builds against 2,450 ps, while every report times against the constraints' 2,780 ps
SYNTH_PERIOD ?= 2450
SYNTH_RUN = SYNTH_THREADS=$(SYNTH_JOBS) SYNTH_PERIOD=$(SYNTH_PERIOD) SYNTH_KEEP_SIZE=20000 nice -n 10 gatesyn tools/synth.tcl
PNR_EXE = /usr/local/bin/laypnr
EQUIV = eqcheck

PNR_JOBS ?= 4
PNR_SYNTH = SYNTH_THREADS=$(SYNTH_JOBS) SYNTH_PERIOD=$(SYNTH_PERIOD) SYNTH_STAGES=$(PNR_BUILD)/synth/stages nice -n 10 gatesyn tools/synth.tcl
PNR_LAYOUT = PNR_EXE=$(PNR_EXE) PNR_CORES=$(PNR_JOBS) nice -n 10 tools/pnr.sh layout
PNR_EQUIV = EQUIV_BLACKBOX="$(ELAB_BLACKBOX)" EQUIV_MODELS="$(ELAB_MODELS)" nice -n 10 tools/pnr.sh equiv

# RTL against RTL: gold, gate, work folder, top, black boxes, then defines
RTL_EQUIV = $(abspath tools/rtl_equiv.sh)
export RTL_EQUIV

# Netlist runs in the team simulator, cell timing off
NETLIST_SIM_FLAGS = -nospecify
NETLIST_TEST_STATE ?=
