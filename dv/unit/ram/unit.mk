# RAM wrapper unit test in Icarus, as arrays and mapped to the macro models
#
# make -f dv/unit/ram/unit.mk [icarus] [icarus-macros]

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(abspath $(ROOT)/../build/ram)

RTL := \
  $(ROOT)/rtl/prim/ppk_macro_pkg.sv \
  $(ROOT)/rtl/prim/ppk_ram_sp.sv \
  $(ROOT)/rtl/prim/ppk_ram_1r1w.sv

MODELS := $(wildcard $(ROOT)/syn/models/*.v)

TB := \
  $(ROOT)/dv/unit/ram/tb_ppk_ram_check.sv \
  $(ROOT)/dv/unit/ram/tb_ppk_ram.sv

.PHONY: all icarus icarus-macros clean

all: icarus icarus-macros

icarus:
	@mkdir -p $(BUILD)/icarus
	@echo "ram unit: Icarus build, arrays"
	iverilog -g2012 -s tb_ppk_ram -o $(BUILD)/icarus/tb_ppk_ram.vvp $(RTL) $(TB) \
	  > $(BUILD)/icarus/build.log 2>&1 || (grep -v sorry $(BUILD)/icarus/build.log; exit 1)
	@echo "ram unit: Icarus run, arrays"
	vvp -n $(BUILD)/icarus/tb_ppk_ram.vvp

# Synthesis maps the wrappers to macros, so their models run the same test
icarus-macros:
	@mkdir -p $(BUILD)/icarus-macros
	@echo "ram unit: Icarus build, macro models"
	iverilog -g2012 -D PPK_SRAM_MACROS -s tb_ppk_ram -o $(BUILD)/icarus-macros/tb_ppk_ram.vvp \
	  $(MODELS) $(RTL) $(TB) > $(BUILD)/icarus-macros/build.log 2>&1 || \
	  (grep -v sorry $(BUILD)/icarus-macros/build.log; exit 1)
	@echo "ram unit: Icarus run, macro models"
	vvp -n $(BUILD)/icarus-macros/tb_ppk_ram.vvp

clean:
	rm -rf $(BUILD)/icarus $(BUILD)/icarus-macros
