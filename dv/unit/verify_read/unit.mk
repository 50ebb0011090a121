# Read step unit test, run from the build folder: make -f <repo>/dv/unit/verify_read/unit.mk
UNIT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT ?= $(abspath $(UNIT_DIR)/../../..)
SEED ?= 1
VERILATOR_COVERAGE ?=
TEAM_SIM ?= $(ROOT)/tools/team_sim.sh
include $(ROOT)/tools/tools.mk
RTL := $(ROOT)/rtl/core/ppk_pkg.sv $(ROOT)/rtl/core/ppk_verify_read.sv
CHECK := $(addprefix $(ROOT)/rtl/check/,ppk_handshake_check.sv ppk_verify_check.sv \
         ppk_verify_read_check.sv ppk_store_check.sv ppk_approx_check.sv ppk_verify_bind.sv)
TB := $(UNIT_DIR)/tb_verify_read_bench.sv $(UNIT_DIR)/tb_verify_read.sv

# Each simulator runs the test twice: once within the ruleset limits with every assertion on,
# and once with every read of an item at one bank, built with the define that turns off the
# one assertion such images break. The second Verilator run keeps its coverage data apart.
PAST_LIMITS := $(UNIT_DIR)/past_limits.sv

# Loops are kept rolled, because unrolled the twelve steps and the benches take minutes to compile
VERILATOR_FLAGS := --binary $(VERILATOR_COVERAGE) --assert --unroll-count 4 -Wno-fatal -Wno-lint \
                   -Wno-style --x-initial unique --x-assign unique --top-module tb_verify_read

.PHONY: verify-read-verilator verify-read-icarus verify-read-team verify-read-synth
verify-read-verilator:
	@echo "read step unit: Verilator build within the limits"
	verilator $(VERILATOR_FLAGS) $(RTL) $(CHECK) $(TB) -Mdir read_obj -o tb > verilator_build.log 2>&1 || \
	  (tail -40 verilator_build.log; exit 1)
	./read_obj/tb +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)
	@echo "read step unit: Verilator build past the limits"
	verilator $(VERILATOR_FLAGS) $(PAST_LIMITS) $(RTL) $(CHECK) $(TB) -Mdir past_obj -o tb \
	  > verilator_past_build.log 2>&1 || (tail -40 verilator_past_build.log; exit 1)
	./past_obj/tb +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +verilator+coverage+file+coverage_past.dat

# Icarus has no concurrent assertions, so the checkers stay out. It runs every case with half
# the items, because the full run takes about ten minutes there, and a hung run is stopped.
ICARUS_LIMIT ?= 1200

verify-read-icarus:
	@echo "read step unit: Icarus build within the limits"
	iverilog -g2012 -s tb_verify_read -o read.vvp $(RTL) $(TB) > icarus_build.log 2>&1 || \
	  (grep -v sorry icarus_build.log; exit 1)
	timeout $(ICARUS_LIMIT) vvp -n read.vvp +seed=$(SEED) +short || \
	  { status=$$?; [ $$status -ne 124 ] || echo "FAIL: Icarus run stopped after $(ICARUS_LIMIT) s"; exit $$status; }
	@echo "read step unit: Icarus build past the limits"
	iverilog -g2012 -s tb_verify_read -o past.vvp $(PAST_LIMITS) $(RTL) $(TB) > icarus_past_build.log 2>&1 || \
	  (grep -v sorry icarus_past_build.log; exit 1)
	timeout $(ICARUS_LIMIT) vvp -n past.vvp +seed=$(SEED) +short || \
	  { status=$$?; [ $$status -ne 124 ] || echo "FAIL: Icarus run stopped after $(ICARUS_LIMIT) s"; exit $$status; }

verify-read-team:
	printf '%s\n' $(RTL) $(CHECK) > verify_read.f
	$(TEAM_SIM) tb_verify_read $(SEED) -f verify_read.f $(TB) +seed=$(SEED)
	printf '%s\n' $(PAST_LIMITS) $(RTL) $(CHECK) > verify_read_past.f
	$(TEAM_SIM) tb_verify_read $(SEED) -f verify_read_past.f $(TB) +seed=$(SEED)

# Time the word and index steps alone, each through a wrapper with its sizes, since synthesis
# takes no parameters
SYNTH_DIR ?= $(CURDIR)/synth
SYNTH_STEPS := word index
verify-read-synth:
	@for step in $(SYNTH_STEPS); do \
	  mkdir -p $(SYNTH_DIR)/$$step; \
	  echo "read step synthesis: $$step step, log in $(SYNTH_DIR)/$$step/synth.log"; \
	  (cd $(ROOT) && SYNTH_TOP=ppk_verify_read_$$step $(SYNTH_RUN) $(UNIT_DIR)/synth.f $(SYNTH_DIR)/$$step \
	    > $(SYNTH_DIR)/$$step/synth.log 2>&1) || exit 1; \
	  grep -E "^(wns|tns|worst slack)" $(SYNTH_DIR)/$$step/synth.log; \
	done
