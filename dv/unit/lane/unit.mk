# Lane unit test, run from a build folder:
#   make -f <repo>/dv/unit/lane/unit.mk [sim-verilator|sim-icarus|sim-team|lint] SEED=n

REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
SEED ?= 1
VERILATOR_COVERAGE ?=

# Stop a hung Icarus run. The run took 141 s on a shared, busy machine.
ICARUS_LIMIT ?= 600

# The approximate matcher is part of the lane
APPROX := $(REPO)/rtl/core/ppk_approx.sv

RTL := \
  $(REPO)/rtl/core/ppk_pkg.sv \
  $(REPO)/rtl/prim/ppk_fifo.sv \
  $(REPO)/rtl/prim/ppk_skid.sv \
  $(REPO)/rtl/prim/ppk_ram_sp.sv \
  $(REPO)/rtl/prim/ppk_ram_1r1w.sv \
  $(REPO)/rtl/core/ppk_decode.sv \
  $(REPO)/rtl/core/ppk_prefilter.sv \
  $(REPO)/rtl/core/ppk_history.sv \
  $(REPO)/rtl/core/ppk_lane_input.sv \
  $(REPO)/rtl/core/ppk_lane_scan.sv \
  $(REPO)/rtl/core/ppk_lane_cand.sv \
  $(REPO)/rtl/core/ppk_lane_ctx.sv \
  $(REPO)/rtl/core/ppk_lane_save.sv \
  $(REPO)/rtl/core/ppk_lane_ctrl.sv \
  $(REPO)/rtl/core/ppk_lane.sv \
  $(APPROX)

CHECK := \
  $(REPO)/rtl/check/ppk_handshake_check.sv \
  $(REPO)/rtl/check/ppk_fifo_check.sv \
  $(REPO)/rtl/check/ppk_lane_check.sv \
  $(REPO)/rtl/check/ppk_lane_input_check.sv \
  $(REPO)/rtl/check/ppk_lane_ctrl_check.sv \
  $(REPO)/rtl/check/ppk_lane_save_check.sv \
  $(REPO)/rtl/check/ppk_prim_bind.sv \
  $(REPO)/rtl/check/ppk_lane_bind.sv

TB := $(REPO)/dv/unit/lane/tb_lane.sv

.PHONY: all lint sim-verilator sim-icarus sim-team

all: lint sim-verilator sim-icarus sim-team

lint:
	@echo "lint: lane RTL"
	verilator --lint-only -Wall --top-module ppk_lane $(RTL)

obj_lane/Vtb_lane: $(RTL) $(CHECK) $(TB)
	@echo "build: Verilator with assertions"
	verilator --binary $(VERILATOR_COVERAGE) --assert --unroll-count 4 --timing -Wno-fatal -Wno-lint -Wno-style -O2 \
	  --top-module tb_lane -Mdir obj_lane $(RTL) $(CHECK) $(TB) >verilator_build.log 2>&1 \
	  || (tail -30 verilator_build.log; exit 1)

sim-verilator: obj_lane/Vtb_lane
	@echo "run: Verilator, seed $(SEED)"
	./obj_lane/Vtb_lane +seed=$(SEED) | tee sim_verilator.log
	@grep -q "^PASS" sim_verilator.log

sim-icarus: $(RTL) $(TB)
	@echo "run: Icarus, seed $(SEED), checkers left out, stopped after $(ICARUS_LIMIT) s"
	rm -f tb_lane.vvp
	iverilog -g2012 -o tb_lane.vvp -s tb_lane $(RTL) $(TB) 2>&1 | grep -v "constant selects\|unique/unique0"; test -f tb_lane.vvp
	{ timeout $(ICARUS_LIMIT) vvp -n tb_lane.vvp +seed=$(SEED); \
	  [ $$? -ne 124 ] || echo "FAIL: Icarus run stopped after $(ICARUS_LIMIT) s"; } | tee sim_icarus.log
	@grep -q "^PASS" sim_icarus.log

sim-team: $(RTL) $(CHECK) $(TB)
	@echo "run: team simulator, seed $(SEED)"
	$(TEAM_SIM) tb_lane $(SEED) $(RTL) $(CHECK) $(TB) +seed=$(SEED) | tee sim_team.log
	@grep -q "^PASS" sim_team.log
