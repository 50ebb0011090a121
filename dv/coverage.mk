# Line, branch and cover point coverage

COV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
COV_BUILD ?= $(BUILD)/coverage
COV_SEED ?= $(SEED)
COV_JOBS ?= $(JOBS)
COV_TARGET ?= 90
COV_WAIVERS := $(COV_ROOT)/dv/coverage_waivers.txt
COV_FLAGS := --coverage-line --coverage-user

# The top-level build alone takes about ten minutes, so its smoke tests run only with COV_TOP=1
COV_TOP ?= 0
COV_TOP_TESTS ?= $(DV_TESTS_VERILATOR)

# Unit and fragment target of every unit testbench
COV_UNITS := dispatch:dispatch-unit-verilator rsm:verilator ctx:ctx-verilator \
             verify:verify-verilator approx:approx-verilator track:verilator lane:sim-verilator
COV_UNIT_NAMES := $(foreach unit,$(COV_UNITS),$(word 1,$(subst :, ,$(unit))))
COV_UNIT_DATA := $(COV_UNIT_NAMES:%=$(COV_BUILD)/unit/%/coverage.dat)

.PHONY: coverage coverage-tools coverage-units coverage-top coverage-report

coverage:
	@echo "coverage: build folder $(COV_BUILD)"
	@start=$$(date +%s); \
	for step in tools units top report; do \
	  $(MAKE) --no-print-directory -C $(COV_ROOT) BUILD=$(BUILD) COV_BUILD=$(COV_BUILD) \
	    COV_TOP=$(COV_TOP) coverage-$$step || exit 1; \
	done; \
	echo "coverage: finished in $$(( $$(date +%s) - start )) s"

# Check the tools before anything runs
coverage-tools:
	@for tool in verilator verilator_coverage python3; do \
	  command -v $$tool > /dev/null || { echo "coverage: $$tool not found"; exit 1; }; \
	done

# Build and run the unit testbenches side by side
coverage-units:
	@rm -rf $(COV_BUILD)/unit
	@$(MAKE) --no-print-directory -C $(COV_ROOT) -j$(COV_JOBS) BUILD=$(BUILD) \
	  COV_BUILD=$(COV_BUILD) $(COV_UNIT_DATA)

# A testbench that reports failures still leaves its data, which is kept and the failure shown
$(COV_BUILD)/unit/%/coverage.dat:
	@mkdir -p $(@D)
	@echo "coverage: $* unit building and running"
	@target=$(word 2,$(subst :, ,$(filter $*:%,$(COV_UNITS)))); \
	status=0; cd $(@D) && $(MAKE) --no-print-directory -f $(COV_ROOT)/dv/unit/$*/unit.mk $$target \
	  BUILD=$(@D) SEED=$(COV_SEED) DISPATCH_SEED=$(COV_SEED) VERILATOR_COVERAGE='$(COV_FLAGS)' \
	  > run.log 2>&1 || status=$$?; \
	if [ ! -s coverage.dat ]; then \
	  echo "coverage: $* unit left no data, see $(@D)/run.log"; exit 1; \
	elif [ $$status -ne 0 ] || grep -qE '^(ERROR|FAIL)|%Error' run.log; then \
	  echo "coverage: $* unit done, its test FAILED, see $(@D)/run.log"; echo FAIL > test.result; \
	else echo "coverage: $* unit done"; echo PASS > test.result; fi

# Add coverage flags to the top-level Verilator build through a second makefile. Every test
# writes its own data file, because the tests run side by side in one folder.
coverage-top:
ifeq ($(COV_TOP),1)
	@mkdir -p $(COV_BUILD)/top
	@rm -f $(COV_BUILD)/top/verilator/full/*.result
	@find $(COV_BUILD)/top/verilator/full -maxdepth 1 -name "*.dat" -delete 2>/dev/null || true
	@printf '%s\n' 'DV_VERILATOR_FLAGS += $(COV_FLAGS)' 'COV_RUN_BASE := $$(DV_VERILATOR_RUN)' \
	  'DV_VERILATOR_RUN = $$(COV_RUN_BASE) +verilator+coverage+file+$$(*F).dat' > $(COV_BUILD)/top/coverage.mk
	@echo "coverage: top-level smoke tests $(COV_TOP_TESTS), full build"
	@$(MAKE) --no-print-directory -f $(COV_ROOT)/dv/dv.mk -f $(COV_BUILD)/top/coverage.mk \
	  -j$(COV_JOBS) DV_BUILD=$(COV_BUILD)/top DV_SEED=$(COV_SEED) DV_JOBS=$(COV_JOBS) DV_ONLY=verilator \
	  DV_TESTS_VERILATOR='$(COV_TOP_TESTS)' DV_TESTS_VERILATOR_REDUCED= dv-results
	@ls $(COV_BUILD)/top/verilator/full/*.dat > /dev/null 2>&1 \
	  || { echo "coverage: top-level tests left no data"; exit 1; }
else
	@echo "coverage: top-level tests skipped, set COV_TOP=1 to add them"
endif

# Merge, apply the waivers and report against the target
COV_TOP_DATA := $(if $(filter 1,$(COV_TOP)),$(wildcard $(COV_BUILD)/top/verilator/full/*.dat))

coverage-report:
	@echo "coverage: merging"
	@rm -rf $(COV_BUILD)/report && mkdir -p $(COV_BUILD)/report
	@verilator_coverage --write $(COV_BUILD)/report/merged.dat $(COV_UNIT_DATA) $(COV_TOP_DATA)
	@python3 $(COV_ROOT)/dv/coverage_report.py --root $(COV_ROOT) --work $(COV_BUILD)/report \
	  --waivers $(COV_WAIVERS) --target $(COV_TARGET) --rtl $(COV_ROOT)/rtl/ppk.f \
	  $(foreach unit,$(COV_UNIT_NAMES),--run $(unit)=$(COV_BUILD)/unit/$(unit)) \
	  $(if $(COV_TOP_DATA),--run top=$(COV_BUILD)/top/verilator/full)
