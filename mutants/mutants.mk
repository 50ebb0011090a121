# Mutation run, included by the top Makefile
#
#   make mutants                        every row, one mutant a job
#   make mutants MUTANT_IDS="M07 M21"   the named rows

MUTANT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MUTANT_BUILD ?= $(abspath $(MUTANT_DIR)/../../build/mutants)
MUTANT_JOBS ?= $(shell nproc)
MUTANT_TIMEOUT ?= 900
MUTANT_IDS ?=

.PHONY: mutants
mutants:
	MUTANT_BUILD=$(MUTANT_BUILD) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  $(MUTANT_DIR)/run.sh -j $(MUTANT_JOBS) $(MUTANT_IDS)
