# Ruleset manager unit test in Verilator and Icarus
#
# make -f dv/unit/rsm/unit.mk [verilator] [icarus] [team] [team-reduced] [SEED=n] [DEFS=-DPPK_REDUCED]

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(abspath $(ROOT)/../build/rsm)
SEED ?= 1
VERILATOR_COVERAGE ?=
DEFS ?=
TEAM_SIM ?= $(ROOT)/tools/team_sim.sh

RTL := \
  $(ROOT)/rtl/core/ppk_pkg.sv \
  $(ROOT)/rtl/prim/ppk_fifo.sv \
  $(ROOT)/rtl/prim/ppk_rr_arb.sv \
  $(ROOT)/rtl/prim/ppk_ram_sp.sv \
  $(ROOT)/rtl/prim/ppk_ram_1r1w.sv \
  $(ROOT)/rtl/core/ppk_rsm_slots.sv \
  $(ROOT)/rtl/core/ppk_rsm_load.sv \
  $(ROOT)/rtl/core/ppk_rsm_fill.sv \
  $(ROOT)/rtl/core/ppk_rsm.sv

CHECK := \
  $(ROOT)/rtl/check/ppk_handshake_check.sv \
  $(ROOT)/rtl/check/ppk_fifo_check.sv \
  $(ROOT)/rtl/check/ppk_rsm_slots_check.sv \
  $(ROOT)/rtl/check/ppk_rsm_check.sv \
  $(ROOT)/rtl/check/ppk_result_check.sv \
  $(ROOT)/rtl/check/ppk_result_lane_check.sv \
  $(ROOT)/rtl/check/ppk_slot_result_bind.sv

TB := $(ROOT)/dv/unit/rsm/tb_ppk_rsm.sv

.PHONY: all verilator icarus team team-reduced clean

all: verilator icarus

# Checkers bound in; Verilator runs the concurrent assertions
verilator:
	@mkdir -p $(BUILD)/verilator
	@echo "rsm unit: Verilator build"
	verilator --binary $(VERILATOR_COVERAGE) --assert --unroll-count 4 --timing $(DEFS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_ppk_rsm -Mdir $(BUILD)/verilator -o tb_ppk_rsm \
	  $(RTL) $(CHECK) $(TB) > $(BUILD)/verilator/build.log 2>&1 || \
	  (tail -40 $(BUILD)/verilator/build.log; exit 1)
	@echo "rsm unit: Verilator run, seed $(SEED)"
	$(BUILD)/verilator/tb_ppk_rsm +verilator+seed+$(SEED)

# Icarus has no concurrent assertions, so checkers stay out
icarus:
	@mkdir -p $(BUILD)/icarus
	@echo "rsm unit: Icarus build"
	iverilog -g2012 $(DEFS) -s tb_ppk_rsm -o $(BUILD)/icarus/tb_ppk_rsm.vvp $(RTL) $(TB) \
	  > $(BUILD)/icarus/build.log 2>&1 || (grep -v sorry $(BUILD)/icarus/build.log; exit 1)
	@echo "rsm unit: Icarus run"
	vvp -n $(BUILD)/icarus/tb_ppk_rsm.vvp

# The simulator with the checkers bound in, full build or reduced
team:
	@mkdir -p $(BUILD)
	@echo "rsm unit: simulator run, seed $(SEED) $(DEFS)"
	cd $(BUILD) && $(TEAM_SIM) tb_ppk_rsm $(SEED) $(DEFS) $(RTL) $(CHECK) $(TB) | tee $(BUILD)/team.log
	@grep -qE '^[0-9]+ passed, 0 failed' $(BUILD)/team.log

team-reduced:
	@$(MAKE) --no-print-directory -f $(ROOT)/dv/unit/rsm/unit.mk team DEFS=-DPPK_REDUCED

clean:
	rm -rf $(BUILD)/verilator $(BUILD)/icarus
