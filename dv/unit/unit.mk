# Unit tests, each run by its own make fragment in its own build folder

UNIT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
UNIT_BUILD ?= $(BUILD)/test/unit

# Name, fragment and target of every unit run
UNIT_RUNS := \
  dispatch_verilator:dispatch:dispatch-unit-verilator \
  dispatch_icarus:dispatch:dispatch-unit-icarus \
  rsm_verilator:rsm:verilator \
  rsm_icarus:rsm:icarus \
  ram_icarus:ram:icarus \
  ram_macros_icarus:ram:icarus-macros \
  ctx_verilator:ctx:ctx-verilator \
  ctx_icarus:ctx:ctx-icarus \
  verify_verilator:verify:verify-verilator \
  verify_icarus:verify:verify-icarus \
  approx_verilator:approx:approx-verilator \
  approx_icarus:approx:approx-icarus \
  approx_team:approx:approx-sim \
  verify_team:verify:verify-sim \
  lane_team:lane:sim-team \
  model_team:model:model-test-sim \
  track_verilator:track:verilator \
  track_icarus:track:icarus \
  track_team:track:team \
  lane_verilator:lane:sim-verilator \
  lane_icarus:lane:sim-icarus \
  model_verilator:model:model-test-verilator \
  model_icarus:model:model-test-icarus \
  verify_read_verilator:verify_read:verify-read-verilator \
  verify_read_icarus:verify_read:verify-read-icarus \
  verify_read_team:verify_read:verify-read-team

# Known issues of the unit runs, each with its reason
UNIT_KNOWN_ISSUES :=

UNIT_RESULTS := $(foreach run,$(UNIT_RUNS),$(UNIT_BUILD)/$(word 1,$(subst :, ,$(run))).result)

# Verilator runs keep line, branch and cover point data, which the coverage step reuses
UNIT_COVERAGE := --coverage-line --coverage-user

unit: $(UNIT_RESULTS)

# Run one fragment target and keep its verdict. A run passes only with its closing count or
# PASS line in the log, because some fragments pipe the simulator into tee and so lose its
# exit status when it dies early. Verilator's C++ is compiled at -O1, as for the full
# model, because a unit build takes minutes at the default optimization and its run seconds.
$(UNIT_BUILD)/%.result:
	@mkdir -p $(UNIT_BUILD)/$*
	@run="$(filter $*:%,$(UNIT_RUNS))"; unit=$$(echo $$run | cut -d: -f2); target=$$(echo $$run | cut -d: -f3); \
	if [ "$$unit" = model ]; then fragment=$(UNIT_ROOT)/dv/model/model.mk; \
	else fragment=$(UNIT_ROOT)/dv/unit/$$unit/unit.mk; fi; \
	echo "unit $*: running"; \
	case $* in *_verilator) coverage='$(UNIT_COVERAGE)';; *) coverage=;; esac; \
	if cd $(UNIT_BUILD)/$* && rm -f coverage.dat && $(MAKE) --no-print-directory -f $$fragment $$target \
	     BUILD=$(UNIT_BUILD)/$* MODEL_BUILD=$(UNIT_BUILD)/$* SEED=$(SEED) DISPATCH_SEED=$(SEED) \
	     VERILATOR_COVERAGE="$$coverage" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 > run.log 2>&1 \
	   && ! grep -qE '^(ERROR|FAIL)|%Error' run.log \
	   && ! grep -E '^[0-9]+ passed, [0-9]+ failed' run.log | grep -qv ' 0 failed' \
	   && grep -qE '^([0-9]+ passed, 0 failed|PASS)[[:space:]]*$$' run.log; then \
	  echo PASS > $@; echo "unit $*: passed"; \
	else echo FAIL > $@; echo "unit $*: FAILED, see $(UNIT_BUILD)/$*/run.log"; fi
