# Store crossbar unit test, run from a build folder
#   make -f <repo>/dv/unit/store/unit.mk [store-verilator|store-icarus|store-sim] [SEED=n]

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
SEED ?= 1
VERILATOR_COVERAGE ?=
TEAM_SIM ?= $(ROOT)/tools/team_sim.sh

RTL := $(ROOT)/rtl/core/ppk_pkg.sv $(ROOT)/rtl/prim/ppk_ram_sp.sv $(ROOT)/rtl/core/ppk_store_xbar.sv
CHECK := $(ROOT)/rtl/check/ppk_store_check.sv $(ROOT)/rtl/check/ppk_verify_bind.sv
TB := $(ROOT)/dv/unit/store/tb_ppk_store_bench.sv $(ROOT)/dv/unit/store/tb_ppk_store.sv

# Stop a hung Icarus run
ICARUS_LIMIT ?= 1200

.PHONY: store-verilator store-icarus store-sim
store-verilator:
	@echo "store unit: Verilator build"
	verilator --binary $(VERILATOR_COVERAGE) --assert --timing -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_ppk_store $(RTL) $(CHECK) $(TB) -Mdir store_obj -o tb
	@echo "store unit: Verilator run, seed $(SEED)"
	./store_obj/tb +seed=$(SEED)

# Icarus has no concurrent assertions, so the checker stays out
store-icarus:
	@echo "store unit: Icarus build"
	iverilog -g2012 -s tb_ppk_store -o store.vvp $(RTL) $(TB) > icarus_build.log 2>&1 || \
	  (grep -v sorry icarus_build.log; exit 1)
	@echo "store unit: Icarus run, seed $(SEED), stopped after $(ICARUS_LIMIT) s"
	timeout $(ICARUS_LIMIT) vvp -n store.vvp +seed=$(SEED) || \
	  { status=$$?; [ $$status -ne 124 ] || echo "FAIL: Icarus run stopped after $(ICARUS_LIMIT) s"; exit $$status; }

store-sim:
	printf '%s\n' $(RTL) $(CHECK) > store.f
	$(TEAM_SIM) tb_ppk_store $(SEED) -f store.f $(TB) +seed=$(SEED)
