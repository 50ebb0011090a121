# Mutation run, included by the top Makefile. A top-level run ends at its first error.
#
#   make mutants                        every row, one mutant a job
#   make mutants MUTANT_IDS="M07 M21"   the named rows

MUTANT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MUTANT_BUILD ?= $(abspath $(MUTANT_DIR)/../build/mutants)
MUTANT_JOBS ?= $(shell nproc)
# The verifier's Verilator build alone took 1,050 s on two busy cores, and a run that is
# stopped gives no verdict
MUTANT_TIMEOUT ?= 2400
MUTANT_IDS ?=

.PHONY: mutants
mutants:
	MUTANT_BUILD=$(MUTANT_BUILD) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  TEAM_SIM='$(TEAM_SIM)' DV_TEAM_STATE='$(TEAM_SIM_RANDOM_STATE) $(TEAM_SIM_FIRST_ERROR)' \
	  $(MUTANT_DIR)/run.sh -j $(MUTANT_JOBS) $(MUTANT_IDS)

# Equivalence proofs of the rows marked equivalent, one eqy run, sby run or equivalence
# check a row
#
#   make mutants-equiv                  every proof in mutants/equiv
#   make mutants-equiv EQUIV_IDS=M21    the named rows

EQUIV_IDS ?= $(notdir $(wildcard $(MUTANT_DIR)/equiv/M*))
EQUIV_BUILD = $(BUILD)/mutants/equiv
EQUIV_JOBS ?= $(shell nproc)

.PHONY: mutants-equiv $(addprefix mutants-equiv-,$(EQUIV_IDS))
mutants-equiv: $(addprefix mutants-equiv-,$(EQUIV_IDS))

# Prove each row against a copy of the RTL taken at the start, so both sides see one version.
# A row's folder holds an eqy file, an sby file or an .equiv file (mutants/equiv.sh), each of
# which reads gold/ and gate/ from the work folder. The last line of a passed check is
# "equiv: proved", which a failed step never reaches.
$(addprefix mutants-equiv-,$(EQUIV_IDS)): mutants-equiv-%:
	@echo "equiv: $*, work folder $(EQUIV_BUILD)/$*"
	rm -rf $(EQUIV_BUILD)/$*
	mkdir -p $(EQUIV_BUILD)/$*/gold
	cp -r $(MUTANT_DIR)/../rtl $(EQUIV_BUILD)/$*/gold/
	$(MUTANT_DIR)/run.sh --apply $* $(EQUIV_BUILD)/$*/gate
	@proof=$(MUTANT_DIR)/equiv/$*/$*; cd $(EQUIV_BUILD)/$* && \
	if [ -f $$proof.eqy ]; then \
	  echo "equiv: $*, eqy $$proof.eqy"; \
	  eqy -j $(EQUIV_JOBS) -f $$proof.eqy -d work > proof.log 2>&1; \
	elif [ -f $$proof.sby ]; then \
	  echo "equiv: $*, sby $$proof.sby"; \
	  TMPDIR=/tmp nice sby -f $$proof.sby -d work > proof.log 2>&1; \
	elif [ -f $$proof.equiv ]; then \
	  echo "equiv: $*, equivalence checking $$proof.equiv"; \
	  $(MUTANT_DIR)/equiv.sh $$proof.equiv . 2>&1 | tee proof.log; \
	else \
	  echo "equiv: $* has no eqy, sby or .equiv file" > proof.log; false; \
	fi || { tail -n 20 proof.log; echo "equiv: $* not proved"; exit 1; }
	@grep -Eq 'DONE \(PASS|^equiv: proved$$' $(EQUIV_BUILD)/$*/proof.log || { echo "equiv: $* not proved"; exit 1; }
	@echo "equiv: $* proved"

# Deliberate test bugs: each row of mutants/planted.tsv is applied to a copy of the RTL and
# must be caught by its test, exactly as a mutant is
.PHONY: planted
planted:
	@echo "planted: deliberate test bugs of mutants/planted.tsv, each must be caught"
	MUTANT_TABLE=$(MUTANT_DIR)/planted.tsv MUTANT_BUILD=$(BUILD)/planted MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  TEAM_SIM='$(TEAM_SIM)' DV_TEAM_STATE='$(TEAM_SIM_RANDOM_STATE) $(TEAM_SIM_FIRST_ERROR)' \
	  $(MUTANT_DIR)/run.sh -j $(MUTANT_JOBS)
	@rows=$$(tail -n +2 $(MUTANT_DIR)/planted.tsv | grep -c .); \
	caught=$$(awk -F'\t' '$$2 == "killed"' $(BUILD)/planted/results.tsv 2> /dev/null | grep -c . || true); \
	echo "planted: $$caught of $$rows test bugs caught"; \
	test "$$rows" -gt 0 && test "$$caught" -eq "$$rows"
