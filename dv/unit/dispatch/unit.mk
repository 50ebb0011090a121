# Dispatcher unit test, run from the build folder:
#   make -f <repo>/dv/unit/dispatch/unit.mk dispatch-unit

DISPATCH_UNIT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
DISPATCH_ROOT := $(abspath $(DISPATCH_UNIT_DIR)/../../..)
DISPATCH_SEED ?= 1
VERILATOR_COVERAGE ?=
TEAM_SIM ?= $(DISPATCH_ROOT)/tools/team_sim.sh

DISPATCH_RTL := \
	$(DISPATCH_ROOT)/rtl/core/ppk_pkg.sv \
	$(DISPATCH_ROOT)/rtl/prim/ppk_rr_arb.sv \
	$(DISPATCH_ROOT)/rtl/prim/ppk_wrr_arb.sv \
	$(DISPATCH_ROOT)/rtl/prim/ppk_ram_1r1w.sv \
	$(DISPATCH_ROOT)/rtl/prim/ppk_skid.sv \
	$(DISPATCH_ROOT)/rtl/core/ppk_dispatch_window.sv \
	$(DISPATCH_ROOT)/rtl/core/ppk_dispatch.sv

DISPATCH_CHECKS := \
	$(DISPATCH_ROOT)/rtl/check/ppk_handshake_check.sv \
	$(DISPATCH_ROOT)/rtl/check/ppk_dispatch_check.sv \
	$(DISPATCH_ROOT)/rtl/check/ppk_dispatch_window_check.sv \
	$(DISPATCH_ROOT)/rtl/check/ppk_front_bind.sv \
	$(DISPATCH_ROOT)/rtl/check/ppk_dispatch_order_check.sv \
	$(DISPATCH_ROOT)/rtl/check/ppk_dispatch_order_bind.sv

DISPATCH_TB := $(DISPATCH_UNIT_DIR)/tb_ppk_dispatch.sv

.PHONY: dispatch-unit dispatch-unit-verilator dispatch-unit-icarus dispatch-unit-team

dispatch-unit: dispatch-unit-verilator dispatch-unit-icarus

# Verilator with the bound checkers and assertions on
dispatch-unit-verilator:
	verilator --binary $(VERILATOR_COVERAGE) --assert --unroll-count 4 --timescale 1ns/1ps -Wno-SYNCASYNCNET \
		--top-module tb_ppk_dispatch -Mdir dispatch_verilator -o tb_ppk_dispatch \
		$(DISPATCH_RTL) $(DISPATCH_CHECKS) $(DISPATCH_TB)
	./dispatch_verilator/tb_ppk_dispatch +verilator+seed+$(DISPATCH_SEED)

# Icarus has no concurrent assertions, so the checkers are left out
dispatch-unit-icarus:
	iverilog -g2012 -o dispatch_icarus.vvp -s tb_ppk_dispatch $(DISPATCH_RTL) $(DISPATCH_TB)
	vvp -n dispatch_icarus.vvp | tee dispatch_icarus.log
	grep -q '^[0-9]* passed, 0 failed$$' dispatch_icarus.log

# The simulator, with the checkers bound in
dispatch-unit-team:
	$(TEAM_SIM) tb_ppk_dispatch $(DISPATCH_SEED) $(DISPATCH_RTL) $(DISPATCH_CHECKS) $(DISPATCH_TB) \
		| tee dispatch_team.log
	grep -q '^[0-9]* passed, 0 failed$$' dispatch_team.log
