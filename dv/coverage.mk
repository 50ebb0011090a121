# Line, branch and cover point coverage

COV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
COV_BUILD ?= $(BUILD)/coverage
COV_SEED ?= $(SEED)
COV_JOBS ?= $(JOBS)
COV_TARGET ?= 90
COV_WAIVERS := $(COV_ROOT)/dv/coverage_waivers.txt

# The top-level tests run only with COV_TOP=1 (the Verilator smoke subsets of make test)
# or COV_TOP=all (every test of make test-all), because the full model is a long build
# and Verilator runs it at a few hundred cycles a second
COV_TOP ?= 0
ifeq ($(COV_TOP),all)
COV_TOP_TESTS ?= $(DV_ALL_VERILATOR)
COV_TOP_REDUCED ?= $(DV_ALL_VERILATOR_REDUCED)
else
COV_TOP_TESTS ?= $(DV_TESTS_VERILATOR)
COV_TOP_REDUCED ?= $(DV_TESTS_VERILATOR_REDUCED)
endif

# Unit and unit run of every unit testbench in Verilator
COV_UNITS := dispatch:dispatch_verilator rsm:rsm_verilator ctx:ctx_verilator \
             verify:verify_verilator approx:approx_verilator track:track_verilator \
             lane:lane_verilator store:store_verilator verify_read:verify_read_verilator
COV_UNIT_NAMES := $(foreach unit,$(COV_UNITS),$(word 1,$(subst :, ,$(unit))))
COV_UNIT_RUNS := $(foreach unit,$(COV_UNITS),$(word 2,$(subst :, ,$(unit))))
COV_UNIT_DATA = $(wildcard $(COV_UNIT_NAMES:%=$(COV_BUILD)/unit/%/coverage*.dat))

.PHONY: coverage coverage-tools coverage-units coverage-top coverage-report

coverage:
	@echo "coverage: build folder $(COV_BUILD)"
	@start=$$(date +%s); status=0; \
	for step in tools units top report; do \
	  $(MAKE) --no-print-directory -C $(COV_ROOT) BUILD=$(BUILD) COV_BUILD=$(COV_BUILD) \
	    COV_TOP=$(COV_TOP) COV_REUSE=$(COV_REUSE) coverage-$$step || status=1; \
	  [ $$step = tools ] && [ $$status = 1 ] && exit 1; \
	done; \
	echo "coverage: finished in $$(( $$(date +%s) - start )) s"; \
	[ $$status = 0 ] || echo "coverage: FAILED"; exit $$status

# Check the tools before anything runs
coverage-tools:
	@for tool in verilator verilator_coverage python3; do \
	  command -v $$tool > /dev/null || { echo "coverage: $$tool not found"; exit 1; }; \
	done

# Run the unit testbenches side by side through make unit, which keeps their data, and
# copy each run's data and verdict. COV_REUSE=1 keeps runs already made by make test.
coverage-units:
	@rm -rf $(COV_BUILD)/unit
	@$(if $(filter 1,$(COV_REUSE)),,rm -f $(COV_UNIT_RUNS:%=$(UNIT_BUILD)/%.result))
	@$(MAKE) --no-print-directory -C $(COV_ROOT) -k -j$(COV_JOBS) BUILD=$(BUILD) \
	  $(COV_UNIT_RUNS:%=$(UNIT_BUILD)/%.result) || true
	@status=0; for unit in $(COV_UNITS); do \
	  name=$${unit%%:*}; run=$${unit#*:}; mkdir -p $(COV_BUILD)/unit/$$name; \
	  if [ ! -s $(UNIT_BUILD)/$$run/coverage.dat ]; then \
	    echo "coverage: $$name unit left no data, see $(UNIT_BUILD)/$$run/run.log"; status=1; continue; \
	  fi; \
	  cp $(UNIT_BUILD)/$$run/coverage*.dat $(COV_BUILD)/unit/$$name/; \
	  cp $(UNIT_BUILD)/$$run.result $(COV_BUILD)/unit/$$name/test.result; \
	  find $(UNIT_BUILD)/$$run -name '*__ver.d' -exec cp {} $(COV_BUILD)/unit/$$name/ \; ; \
	  if grep -q PASS $(UNIT_BUILD)/$$run.result; then echo "coverage: $$name unit done"; \
	  else echo "coverage: $$name unit done, its test FAILED, see $(UNIT_BUILD)/$$run/run.log"; fi; \
	done; exit $$status

# Run the top-level tests in the Verilator model of make test, which writes coverage data
# on every run, and copy each test's data and verdict
coverage-top:
ifneq ($(filter 1 all,$(COV_TOP)),)
	@rm -rf $(COV_BUILD)/top && mkdir -p $(COV_BUILD)/top
	@echo "coverage: top-level tests in Verilator, $(words $(COV_TOP_TESTS)) full and $(words $(COV_TOP_REDUCED)) reduced"
	@$(MAKE) --no-print-directory -f $(COV_ROOT)/dv/dv.mk -k -j$(COV_JOBS) DV_BUILD=$(DV_BUILD) \
	  DV_SEED=$(COV_SEED) DV_JOBS=$(COV_JOBS) DV_ONLY=verilator DV_TESTS_VERILATOR='$(COV_TOP_TESTS)' \
	  DV_TESTS_VERILATOR_REDUCED='$(COV_TOP_REDUCED)' dv-results || true
	@status=0; for run in $(COV_TOP_TESTS:%=full/%) $(COV_TOP_REDUCED:%=reduced/%); do \
	  name=$$(echo $$run | tr / _); \
	  if [ ! -s $(DV_BUILD)/verilator/$$run.dat ]; then \
	    echo "coverage: top-level $$run left no data, see $(DV_BUILD)/verilator/$$run.log"; status=1; continue; \
	  fi; \
	  cp $(DV_BUILD)/verilator/$$run.dat $(COV_BUILD)/top/$$name.dat; \
	  cp $(DV_BUILD)/verilator/$$run.result $(COV_BUILD)/top/$$name.result; \
	done; \
	find $(DV_BUILD)/verilator -name '*__ver.d' -exec cp {} $(COV_BUILD)/top/ \; ; exit $$status
else
	@echo "coverage: top-level tests skipped, set COV_TOP=1 (smoke subsets) or COV_TOP=all to add them"
endif

# Merge, apply the waivers and report against the target
COV_TOP_DATA = $(if $(filter 1 all,$(COV_TOP)),$(wildcard $(COV_BUILD)/top/*.dat))

coverage-report:
	@echo "coverage: merging"
	@rm -rf $(COV_BUILD)/report && mkdir -p $(COV_BUILD)/report
	@verilator_coverage --write $(COV_BUILD)/report/merged.dat $(COV_UNIT_DATA) $(COV_TOP_DATA)
	@python3 $(COV_ROOT)/dv/coverage_report.py --root $(COV_ROOT) --work $(COV_BUILD)/report \
	  --waivers $(COV_WAIVERS) --target $(COV_TARGET) --rtl $(COV_ROOT)/rtl/ppk.f \
	  $(foreach unit,$(COV_UNIT_NAMES),--run $(unit)=$(COV_BUILD)/unit/$(unit)) \
	  $(if $(filter 1 all,$(COV_TOP)),--run top=$(COV_BUILD)/top) \
	  $(foreach known,$(filter verilator/%,$(DV_KNOWN_ISSUES)),--known $(subst /,_,$(known:verilator/%=%)))
