# Context manager unit test in Verilator and Icarus
#
#   make -f dv/unit/ctx/unit.mk            both simulators
#   make -f dv/unit/ctx/unit.mk ctx-icarus SEED=7

CTX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(abspath $(CTX_ROOT)/../build/memory)
SEED ?= 1
VERILATOR_COVERAGE ?=

# Stop a hung Icarus run. The run took 472 s (352 s of CPU) on a shared, busy machine.
CTX_ICARUS_LIMIT ?= 1800

CTX_RTL := \
  $(CTX_ROOT)/rtl/core/ppk_pkg.sv \
  $(wildcard $(CTX_ROOT)/rtl/prim/*.sv) \
  $(CTX_ROOT)/rtl/core/ppk_ctx_banks.sv \
  $(CTX_ROOT)/rtl/core/ppk_ctx_pick.sv \
  $(CTX_ROOT)/rtl/core/ppk_ctx_cmd.sv \
  $(CTX_ROOT)/rtl/core/ppk_ctx_fill.sv \
  $(CTX_ROOT)/rtl/core/ppk_ctx_wb.sv \
  $(CTX_ROOT)/rtl/core/ppk_ctx_load.sv \
  $(CTX_ROOT)/rtl/core/ppk_ctx_save.sv \
  $(CTX_ROOT)/rtl/core/ppk_ctx_table.sv \
  $(CTX_ROOT)/rtl/core/ppk_ctx_lookup.sv \
  $(CTX_ROOT)/rtl/core/ppk_ctx_commit.sv \
  $(CTX_ROOT)/rtl/core/ppk_ctx_mgr.sv \
  $(CTX_ROOT)/rtl/core/ppk_dma.sv \
  $(CTX_ROOT)/rtl/core/ppk_axi_mgr.sv

CTX_CHECK := \
  $(CTX_ROOT)/rtl/check/ppk_handshake_check.sv \
  $(CTX_ROOT)/rtl/check/ppk_fifo_check.sv \
  $(CTX_ROOT)/rtl/check/ppk_axi_mgr_check.sv \
  $(CTX_ROOT)/rtl/check/ppk_dma_check.sv \
  $(CTX_ROOT)/rtl/check/ppk_ctx_check.sv \
  $(CTX_ROOT)/rtl/check/ppk_prim_bind.sv \
  $(CTX_ROOT)/rtl/check/ppk_memory_bind.sv

CTX_TB := \
  $(CTX_ROOT)/dv/unit/ctx/ctx_memory.sv \
  $(CTX_ROOT)/dv/unit/ctx/tb_ppk_ctx_mgr.sv

.PHONY: ctx ctx-verilator ctx-icarus

ctx: ctx-verilator ctx-icarus

ctx-verilator:
	@mkdir -p $(BUILD)/ctx_verilator
	@echo "ctx: building in Verilator"
	verilator --binary $(VERILATOR_COVERAGE) --assert --unroll-count 4 --timing -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_ppk_ctx_mgr -Mdir $(BUILD)/ctx_verilator -o tb_ppk_ctx_mgr \
	  $(CTX_RTL) $(CTX_CHECK) $(CTX_TB) > $(BUILD)/ctx_verilator/build.txt 2>&1 || \
	  (cat $(BUILD)/ctx_verilator/build.txt; exit 1)
	@echo "ctx: running in Verilator, seed $(SEED)"
	$(BUILD)/ctx_verilator/tb_ppk_ctx_mgr +verilator+seed+$(SEED)

ctx-icarus:
	@mkdir -p $(BUILD)
	@echo "ctx: building in Icarus"
	iverilog -g2012 -o $(BUILD)/ctx_icarus.vvp -s tb_ppk_ctx_mgr $(CTX_RTL) $(CTX_TB) \
	  2> $(BUILD)/ctx_icarus_build.txt || (cat $(BUILD)/ctx_icarus_build.txt; exit 1)
	@echo "ctx: running in Icarus, stopped after $(CTX_ICARUS_LIMIT) s"
	timeout $(CTX_ICARUS_LIMIT) vvp -n $(BUILD)/ctx_icarus.vvp || \
	  { status=$$?; [ $$status -ne 124 ] || echo "FAIL: Icarus run stopped after $(CTX_ICARUS_LIMIT) s"; exit $$status; }
