# Verifier unit test, run from the build folder: make -f <repo>/dv/unit/verify/unit.mk
ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
SEED ?= 1
VERILATOR_COVERAGE ?=
RTL := $(ROOT)/rtl/core/ppk_pkg.sv $(ROOT)/rtl/prim/ppk_fifo.sv $(ROOT)/rtl/prim/ppk_rr_arb.sv \
       $(ROOT)/rtl/prim/ppk_ram_sp.sv $(ROOT)/rtl/prim/ppk_skid.sv $(ROOT)/rtl/core/ppk_store_xbar.sv \
       $(ROOT)/rtl/core/ppk_lit_store.sv $(ROOT)/rtl/core/ppk_verify_read.sv \
       $(ROOT)/rtl/core/ppk_fanout.sv $(ROOT)/rtl/core/ppk_verify_hash.sv \
       $(ROOT)/rtl/core/ppk_verify_walk.sv $(ROOT)/rtl/core/ppk_verify_gather.sv \
       $(ROOT)/rtl/core/ppk_verify_pair.sv $(ROOT)/rtl/core/ppk_verify_lane.sv \
       $(ROOT)/rtl/core/ppk_verify.sv
CHECK := $(addprefix $(ROOT)/rtl/check/,ppk_handshake_check.sv ppk_fifo_check.sv ppk_prim_bind.sv \
         ppk_verify_check.sv ppk_verify_read_check.sv ppk_store_check.sv ppk_approx_check.sv \
         ppk_verify_bind.sv)
TB := $(ROOT)/dv/unit/verify/tb_verify.sv

# Stop a hung Icarus run. The run takes about 60 s on an idle core, most of it in the verifier,
# and was stopped at 300 s in its last test on two cores shared with a Verilator build.
ICARUS_LIMIT ?= 3600

.PHONY: verify-verilator verify-icarus verify-sim verify-limits-sim

# Each simulator runs the test twice: within the ruleset limits with every assertion on, and
# with an image outside the limits, whose candidates have more than six hits and four words,
# built with the define that turns off the checkers' limit assertions
VERILATOR_FLAGS := --binary $(VERILATOR_COVERAGE) --assert --unroll-count 4 -Wno-fatal -Wno-lint -Wno-style \
                   --top-module tb_verify

verify-verilator:
	@echo "verify unit: Verilator build within the limits"
	verilator $(VERILATOR_FLAGS) $(RTL) $(CHECK) $(TB) -Mdir verify_obj -o tb
	./verify_obj/tb +seed=$(SEED)
	@echo "verify unit: Verilator build outside the limits"
	verilator $(VERILATOR_FLAGS) +define+PPK_IMAGE_OUTSIDE_LIMITS $(RTL) $(CHECK) $(TB) -Mdir limits_obj -o tb
	./limits_obj/tb +seed=$(SEED) +outside_limits

# Icarus has no concurrent assertions, so the checkers stay out
verify-icarus:
	@echo "verify unit: Icarus build"
	iverilog -g2012 -s tb_verify -o verify.vvp $(RTL) $(TB) > icarus_build.log 2>&1 || \
	  (grep -v sorry icarus_build.log; exit 1)
	@echo "verify unit: Icarus run, seed $(SEED), stopped after $(ICARUS_LIMIT) s"
	timeout $(ICARUS_LIMIT) vvp -n verify.vvp +seed=$(SEED) || \
	  { status=$$?; [ $$status -ne 124 ] || echo "FAIL: Icarus run stopped after $(ICARUS_LIMIT) s"; exit $$status; }
	@echo "verify unit: Icarus run outside the limits, seed $(SEED), stopped after $(ICARUS_LIMIT) s"
	timeout $(ICARUS_LIMIT) vvp -n verify.vvp +seed=$(SEED) +outside_limits || \
	  { status=$$?; [ $$status -ne 124 ] || echo "FAIL: Icarus run stopped after $(ICARUS_LIMIT) s"; exit $$status; }

verify-sim:
	printf '%s\n' $(RTL) $(CHECK) > verify.f
	$(TEAM_SIM) tb_verify $(SEED) -f verify.f $(TB) +seed=$(SEED)
	@$(MAKE) --no-print-directory -f $(ROOT)/dv/unit/verify/unit.mk verify-limits-sim

verify-limits-sim:
	printf '%s\n' +define+PPK_IMAGE_OUTSIDE_LIMITS $(RTL) $(CHECK) > verify_limits.f
	$(TEAM_SIM) tb_verify $(SEED) -f verify_limits.f $(TB) +outside_limits +seed=$(SEED)
