# Approximate matcher unit test, run from the build folder: make -f <repo>/dv/unit/approx/unit.mk
ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
SEED ?= 1
VERILATOR_COVERAGE ?=
RTL := $(ROOT)/rtl/core/ppk_pkg.sv $(ROOT)/rtl/prim/ppk_fifo.sv $(ROOT)/rtl/core/ppk_approx.sv
CHECK := $(addprefix $(ROOT)/rtl/check/,ppk_handshake_check.sv ppk_fifo_check.sv ppk_prim_bind.sv \
         ppk_verify_check.sv ppk_verify_read_check.sv ppk_store_check.sv ppk_approx_check.sv \
         ppk_verify_bind.sv)
TB := $(ROOT)/dv/unit/approx/tb_approx.sv

.PHONY: approx-verilator approx-icarus approx-sim
approx-verilator:
	verilator --binary $(VERILATOR_COVERAGE) --assert --unroll-count 4 -Wno-fatal -Wno-lint -Wno-style --top-module tb_approx \
	  --x-initial unique --x-assign unique $(RTL) $(CHECK) $(TB) -Mdir approx_obj -o tb
	./approx_obj/tb +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

approx-icarus:
	iverilog -g2012 -s tb_approx -o approx.vvp $(RTL) $(TB)
	vvp -n approx.vvp +seed=$(SEED)

approx-sim:
	printf '%s\n' $(RTL) $(CHECK) > approx.f
	$(TEAM_SIM) tb_approx $(SEED) -f approx.f $(TB)
