# Pupuke-DPI build and test

BUILD ?= $(CURDIR)/build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

RTL_F := rtl/ppk.f
RTL_REDUCED_F := rtl/ppk_reduced.f
CHECK_F := rtl/ppk_check.f
LINT_WAIVERS := rtl/lint.vlt

.PHONY: all ci lint lint-full lint-reduced lint-slang elab test test-summary test-all unit top model formal formal-refcount formal-interval formal-dispatch mutants synth synth-reduced synth-track synth-verify pnr netlist-test netlist-reset coverage clean

all: lint elab test

ci: lint elab test

# Lint both builds with Verilator and slang
lint: lint-full lint-reduced lint-slang

lint-full:
	@echo "lint: Verilator, full build"
	verilator --lint-only -Wall --top-module ppk_top $(LINT_WAIVERS) -f $(RTL_F)

lint-reduced:
	@echo "lint: Verilator, reduced build"
	verilator --lint-only -Wall --top-module ppk_top $(LINT_WAIVERS) -f $(RTL_REDUCED_F)

lint-slang:
	@echo "lint: slang, full and reduced builds"
	slang --top ppk_top --error-limit 20 -Werror -f $(RTL_F)
	slang --top ppk_top --error-limit 20 -Werror -DPPK_REDUCED -f $(RTL_F)

# Read the whole design as synthesis does
elab:
	@echo "elab: latches, loops, undriven and multiply driven nets"
	$(ELAB) --top ppk_top -f $(RTL_F)
	$(ELAB) --top ppk_top -D PPK_REDUCED -f $(RTL_F)

# Unit and top-level tests, one closing count for both. Make starts the jobs in the order of
# TEST_ORDER, longest first, so that the short runs in the simulator fill the cores at the end.
# The models are built first, and their runs are listed after the unit runs, because make
# passes over a run whose model is still building and comes back to it only after it has
# started every later run. The file lists are made in a run of their own, or make starts
# every unit run while it waits for them.
TEST_MODELS = $(DV_BUILD)/verilator/full/sim $(DV_BUILD)/verilator/reduced/sim \
              $(DV_BUILD)/icarus/full/sim.vvp $(DV_BUILD)/icarus/reduced/sim.vvp
TEST_ORDER = $(TEST_MODELS) $(UNIT_RESULTS) $(DV_RESULTS_ICARUS) $(DV_RESULTS_VERILATOR) $(DV_RESULTS_TEAM)

# Start no job server of its own when make runs with -j already, as in CI beside the lint
TEST_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

test:
	@rm -f $(DV_RESULTS) $(UNIT_RESULTS)
	@$(MAKE) --no-print-directory $(foreach sim,verilator icarus team,$(DV_BUILD)/$(sim)/rtl.f)
	@$(MAKE) --no-print-directory -k $(TEST_JOBS) $(TEST_ORDER)
	@$(MAKE) --no-print-directory test-summary

# Count the results of the last make test again, without running anything
test-summary:
	@$(MAKE) --no-print-directory dv-summary DV_ONLY="unit verilator icarus team" \
	  DV_KNOWN_ISSUES="$(DV_KNOWN_ISSUES) $(UNIT_KNOWN_ISSUES)"

# Every top-level test in Verilator, the reduced list in Verilator and Icarus, and the unit
# runs of each simulator in DV_ALL_SIMS (see top-all in dv/dv.mk)
TEST_ALL_UNITS = $(filter $(foreach sim,$(DV_ALL_SIMS),%_$(sim).result),$(UNIT_RESULTS))

test-all:
	@$(MAKE) --no-print-directory -f dv/dv.mk DV_BUILD=$(DV_BUILD) DV_SEED=$(DV_SEED) DV_JOBS=$(JOBS) \
	  DV_ALL_UNITS='$(TEST_ALL_UNITS)' DV_KNOWN_ISSUES='$(DV_KNOWN_ISSUES) $(UNIT_KNOWN_ISSUES)' \
	  DV_ALL_MAKE='$(MAKE) --no-print-directory -C $(CURDIR) BUILD=$(BUILD) SEED=$(SEED)' top-all

# Proofs at small sizes, side by side; a proof that is not decided fails
FORMAL_PROOFS := refcount interval dispatch

FORMAL_JOBS ?= $(shell echo $$(( $(JOBS) < 3 ? $(JOBS) : 3 )))

formal:
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_PROOFS:%=formal-%)

formal-refcount:
	@mkdir -p $(BUILD)/formal
	@echo "formal: slot reference counts"
	cd formal/refcount && sby -f refcount.sby -d $(BUILD)/formal/refcount > /dev/null 2>&1 || \
	  { tail -n 20 $(BUILD)/formal/refcount/logfile.txt; exit 1; }
	@grep -q "DONE (PASS" $(BUILD)/formal/refcount/logfile.txt
	@echo "formal: slot reference counts proved"

formal-interval:
	@mkdir -p $(BUILD)/formal
	@echo "formal: interval runs and OVERFLOW"
	cd formal/interval && sby -f -j 2 interval.sby --prefix $(BUILD)/formal/interval > /dev/null 2>&1 || \
	  { tail -n 20 $(BUILD)/formal/interval_*/logfile.txt; exit 1; }
	@for log in $(BUILD)/formal/interval_*/logfile.txt; do grep -q "DONE (PASS" $$log || exit 1; done
	@echo "formal: interval runs and OVERFLOW passed at their bounds"

formal-dispatch:
	@mkdir -p $(BUILD)/formal
	@echo "formal: dispatcher ordering"
	cd formal/dispatch && sby -f dispatch.sby --prefix $(BUILD)/formal/dispatch > /dev/null 2>&1 || \
	  { tail -n 20 $(BUILD)/formal/dispatch_*/logfile.txt; exit 1; }
	@for log in $(BUILD)/formal/dispatch_*/logfile.txt; do grep -q "DONE (PASS" $$log || exit 1; done
	@echo "formal: dispatcher ordering proved"

# Synthesis at the slow corner, full and reduced builds, with cells and slack by unit
synth:
	@mkdir -p $(BUILD)/synth
	@echo "synth: full design, log in $(BUILD)/synth/synth.log"
	$(SYNTH_RUN) $(RTL_F) $(BUILD)/synth > $(BUILD)/synth/synth.log 2>&1
	@grep -E "^(wns|tns|worst slack)" $(BUILD)/synth/synth.log

synth-reduced:
	@mkdir -p $(BUILD)/synth-reduced
	@echo "synth-reduced: reduced build, log in $(BUILD)/synth-reduced/synth.log"
	$(SYNTH_RUN) $(RTL_F) $(BUILD)/synth-reduced PPK_REDUCED > $(BUILD)/synth-reduced/synth.log 2>&1
	@grep -E "^(wns|tns|worst slack)" $(BUILD)/synth-reduced/synth.log

# Synthesis of one lane's tracker alone, full and reduced tables
synth-track:
	@mkdir -p $(BUILD)/synth-track/full $(BUILD)/synth-track/reduced
	@echo "synth-track: tracker, full tables, log in $(BUILD)/synth-track/full/synth.log"
	SYNTH_TOP=ppk_track $(SYNTH_RUN) $(RTL_F) $(BUILD)/synth-track/full > $(BUILD)/synth-track/full/synth.log 2>&1
	@grep -E "^(wns|tns|worst slack)" $(BUILD)/synth-track/full/synth.log
	@echo "synth-track: tracker, reduced tables, log in $(BUILD)/synth-track/reduced/synth.log"
	SYNTH_TOP=ppk_track $(SYNTH_RUN) $(RTL_F) $(BUILD)/synth-track/reduced PPK_REDUCED \
	  > $(BUILD)/synth-track/reduced/synth.log 2>&1
	@grep -E "^(wns|tns|worst slack)" $(BUILD)/synth-track/reduced/synth.log

# Synthesis of the verifier alone (one lane and both stores), reduced build
synth-verify:
	@mkdir -p $(BUILD)/synth-verify
	@echo "synth-verify: verifier, reduced build, log in $(BUILD)/synth-verify/synth.log"
	SYNTH_TOP=ppk_verify $(SYNTH_RUN) $(RTL_F) $(BUILD)/synth-verify PPK_REDUCED > $(BUILD)/synth-verify/synth.log 2>&1
	@grep -E "^(wns|tns|worst slack)" $(BUILD)/synth-verify/synth.log

DV_BUILD := $(BUILD)/test
UNIT_BUILD := $(BUILD)/test/unit
DV_SEED := $(SEED)
DV_JOBS := $(JOBS)
MUTANT_BUILD := $(BUILD)/mutants

include dv/unit/unit.mk
-include dv/dv.mk
include dv/coverage.mk
include mutants/mutants.mk
-include syn/pnr/pnr.mk
include dv/netlist/netlist.mk

clean:
	rm -rf $(BUILD)
