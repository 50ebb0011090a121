# Unit tests, each run by its own make fragment in its own build folder

UNIT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
UNIT_BUILD ?= $(BUILD)/test/unit

# Name, fragment and target of every unit run, longest first
UNIT_RUNS := \
  ctx_icarus:ctx:ctx-icarus \
  track_icarus:track:icarus \
  verify_verilator:verify:verify-verilator \
  verify_icarus:verify:verify-icarus \
  lane_icarus:lane:sim-icarus \
  track_verilator:track:verilator \
  approx_icarus:approx:approx-icarus \
  lane_verilator:lane:sim-verilator \
  approx_verilator:approx:approx-verilator \
  model_verilator:model:model-test-verilator \
  dispatch_verilator:dispatch:dispatch-unit-verilator \
  ctx_verilator:ctx:ctx-verilator \
  rsm_verilator:rsm:verilator \
  model_icarus:model:model-test-icarus \
  dispatch_icarus:dispatch:dispatch-unit-icarus \
  rsm_icarus:rsm:icarus \
  ram_icarus:ram:icarus \
  ram_macros_icarus:ram:icarus-macros \
  store_verilator:store:store-verilator \
  store_icarus:store:store-icarus \
  verify_read_verilator:verify_read:verify-read-verilator \
  verify_read_icarus:verify_read:verify-read-icarus \
  track_restore_band_team:track:team-restore-band \
  track_small_gap_team:track:team-small-gap \
  track_restore_gate_team:track:team-restore-gate \
  track_restore_gate_full_team:track:team-restore-gate-full \
  track_prev_save_late_team:track:team-prev-save-late \
  track_team:track:team \
  verify_team:verify:verify-sim \
  lane_team:lane:sim-team \
  approx_team:approx:approx-sim \
  model_team:model:model-test-sim \
  store_team:store:store-sim \
  verify_read_team:verify_read:verify-read-team \
  rsm_team:rsm:team \
  rsm_reduced_team:rsm:team-reduced \
  dispatch_team:dispatch:dispatch-unit-team

# Known issues of the unit runs, each with its reason
UNIT_KNOWN_ISSUES :=

UNIT_RESULTS := $(foreach run,$(UNIT_RUNS),$(UNIT_BUILD)/$(word 1,$(subst :, ,$(run))).result)

# Verilator runs keep line, branch and cover point data in coverage*.dat, which the coverage
# step reuses
UNIT_COVERAGE := --coverage-line --coverage-user

unit: $(UNIT_RESULTS)

# Run one fragment target and keep its verdict. A run passes only with its closing count or
# PASS line in the log, because some fragments pipe the simulator into tee and so lose its
# exit status when it dies early. Verilator's C++ is compiled at -O0, as for the full
# model, because a unit build took up to 17 minutes at -O1 and its run takes seconds. The
# fragments also keep loops of more than four passes rolled, which left the verifier's model
# a third smaller.
$(UNIT_BUILD)/%.result:
	@mkdir -p $(UNIT_BUILD)/$*
	@run="$(filter $*:%,$(UNIT_RUNS))"; unit=$$(echo $$run | cut -d: -f2); target=$$(echo $$run | cut -d: -f3); \
	if [ "$$unit" = model ]; then fragment=$(UNIT_ROOT)/dv/model/model.mk; \
	else fragment=$(UNIT_ROOT)/dv/unit/$$unit/unit.mk; fi; \
	echo "unit $*: running"; \
	case $* in *_verilator) coverage='$(UNIT_COVERAGE)';; *) coverage=;; esac; \
	if cd $(UNIT_BUILD)/$* && rm -f coverage*.dat && $(MAKE) --no-print-directory -f $$fragment $$target \
	     BUILD=$(UNIT_BUILD)/$* MODEL_BUILD=$(UNIT_BUILD)/$* SEED=$(SEED) DISPATCH_SEED=$(SEED) \
	     VERILATOR_COVERAGE="$$coverage" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 > run.log 2>&1 \
	   && ! grep -qE '^(ERROR|FAIL)|%Error' run.log \
	   && ! grep -E '^[0-9]+ passed, [0-9]+ failed' run.log | grep -qv ' 0 failed' \
	   && grep -qE '^([0-9]+ passed, 0 failed|PASS)[[:space:]]*$$' run.log; then \
	  echo PASS > $@; echo "unit $*: passed"; \
	else echo FAIL > $@; echo "unit $*: FAILED, see $(UNIT_BUILD)/$*/run.log"; fi
