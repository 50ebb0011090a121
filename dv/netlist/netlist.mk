# Simulation of the reduced build's synthesized netlist

NETLIST ?= $(BUILD)/synth-reduced/ppk_top.v
NETLIST_BUILD ?= $(BUILD)/netlist
NETLIST_TEST ?= reg_reset
NETLIST_SEED ?= 1
NETLIST_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# Cell models of the kit and models of the RAM macros
NETLIST_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELLS = $(wildcard $(NETLIST_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(NETLIST_CELL_DIR)/empty.v
NETLIST_MACROS = $(wildcard $(NETLIST_ROOT)/syn/models/*.v)

.PHONY: netlist-test netlist-reset

# Synthesize the reduced build first when no netlist is there
$(BUILD)/synth-reduced/ppk_top.v:
	$(MAKE) --no-print-directory synth-reduced

$(NETLIST_BUILD)/cells.f: $(NETLIST) $(NETLIST_MACROS)
	@mkdir -p $(dir $@)
	@printf '%s\n' $(NETLIST_CELLS) $(NETLIST_MACROS) $(abspath $(NETLIST)) > $@

# One top-level test on the netlist, with the testbench and reference model of make test
netlist-test: $(NETLIST_BUILD)/cells.f
	@mkdir -p $(NETLIST_BUILD)/test
	@{ echo +define+PPK_REDUCED; echo $(NETLIST_ROOT)/rtl/core/ppk_pkg.sv; cat $<; \
	  echo $(DV_INCLUDES) $(DV_TB_FILES) | tr ' ' '\n'; } > $(NETLIST_BUILD)/test/files.f
	@echo "netlist-test: $(NETLIST_TEST) on $(NETLIST), log in $(NETLIST_BUILD)/test/$(NETLIST_TEST).log"
	@status=0; start=$$(date +%s); cd $(NETLIST_BUILD)/test && $(TEAM_SIM) ppk_tb_top $(NETLIST_SEED) \
	  -f files.f $(NETLIST_SIM_FLAGS) $(NETLIST_TEST_STATE) +TEST=$(NETLIST_TEST) +SEED=$(NETLIST_SEED) \
	  > $(NETLIST_TEST).log 2>&1 || status=$$?; \
	echo "netlist-test: ran for $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED: $(NETLIST_TEST)$$" $(NETLIST_TEST).log \
	   && ! grep -qE '^ERROR|%Error' $(NETLIST_TEST).log; then \
	  echo "netlist-test: $(NETLIST_TEST) passed"; \
	else echo "netlist-test: $(NETLIST_TEST) FAILED"; tail -20 $(NETLIST_TEST).log; exit 1; fi

# Every output known after a reset from unknown state
netlist-reset: $(NETLIST_BUILD)/cells.f
	@mkdir -p $(NETLIST_BUILD)/reset
	@{ cat $<; echo $(NETLIST_ROOT)/dv/netlist/ppk_netlist_reset.sv; } > $(NETLIST_BUILD)/reset/files.f
	@echo "netlist-reset: $(NETLIST) from X, log in $(NETLIST_BUILD)/reset/reset.log"
	@status=0; start=$$(date +%s); cd $(NETLIST_BUILD)/reset && $(TEAM_SIM) ppk_netlist_reset $(NETLIST_SEED) \
	  -f files.f $(NETLIST_SIM_FLAGS) > reset.log 2>&1 || status=$$?; \
	echo "netlist-reset: ran for $$(( $$(date +%s) - start )) s"; \
	grep "^netlist reset\|^ERROR" reset.log | head -45; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED: netlist_reset$$" reset.log; then \
	  echo "netlist-reset: passed"; \
	else echo "netlist-reset: FAILED"; exit 1; fi
