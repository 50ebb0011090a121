# Reference model self-test

MODEL_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
MODEL_BUILD ?= build/model
MODEL_SEED ?= 1
MODEL_SOURCES := $(MODEL_DIR)../../rtl/core/ppk_pkg.sv \
  $(addprefix $(MODEL_DIR),ppk_rule_pkg.sv ppk_ref_pkg.sv ppk_scoreboard.sv tb_ppk_model.sv)
MODEL_INCLUDES := +incdir+$(MODEL_DIR)
SIM_VERILATOR ?= verilator
SIM_ICARUS ?= iverilog
SIM_ICARUS_RUN ?= vvp -n

# Pass only on a summary line with no failure
model_check = grep -q '^[0-9]* passed, 0 failed$$' $(1) || { echo "model self-test failed, see $(1)"; exit 1; }

.PHONY: model-test model-test-verilator model-test-icarus model-test-sim

model-test: model-test-verilator model-test-icarus model-test-sim

model-test-verilator:
	@mkdir -p $(MODEL_BUILD)
	$(SIM_VERILATOR) --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style --top-module tb \
	  -Mdir $(MODEL_BUILD)/verilator -o tb_model $(MODEL_INCLUDES) $(MODEL_SOURCES) > $(MODEL_BUILD)/verilator_build.log
	$(MODEL_BUILD)/verilator/tb_model | tee $(MODEL_BUILD)/verilator.log
	@$(call model_check,$(MODEL_BUILD)/verilator.log)

model-test-icarus:
	@mkdir -p $(MODEL_BUILD)
	$(SIM_ICARUS) -g2012 -o $(MODEL_BUILD)/tb_model.vvp $(MODEL_INCLUDES:+incdir+%=-I%) $(MODEL_SOURCES)
	$(SIM_ICARUS_RUN) $(MODEL_BUILD)/tb_model.vvp | tee $(MODEL_BUILD)/icarus.log
	@$(call model_check,$(MODEL_BUILD)/icarus.log)

# The simulator command comes from the tools include
model-test-sim:
	@mkdir -p $(MODEL_BUILD)
	@test -n "$(TEAM_SIM)" || { echo "TEAM_SIM is not set"; exit 1; }
	cd $(MODEL_BUILD) && $(TEAM_SIM) tb $(MODEL_SEED) +incdir+$(abspath $(MODEL_DIR)) $(abspath $(MODEL_SOURCES)) | tee sim.log
	@$(call model_check,$(MODEL_BUILD)/sim.log)
