# Commands of the team's synthesis, layout, simulation and equivalence tools

SIM_POPPY ?= poppy sim
POPPY_RANDOM_STATE = --two-state=random:$(SEED) --two-state-module ppk_top

ELAB = gatesyn lint --rules chip --no-latches
ELAB_BLACKBOX = --blackbox fakeram7_256x256 --blackbox fakeram7_64x256 \
                --blackbox fakeregfile_128x64 --blackbox fakeregfile_64x64

SYNTH = gatesyn
SYNTH_RUN = SYNTH_THREADS=$(JOBS) gatesyn tools/synth.tcl
PNR_EXE = /usr/local/bin/laypnr
EQUIV = eqcheck
