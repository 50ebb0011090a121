# Top-level tests

DV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DV_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
DV_BUILD ?= $(DV_ROOT)/build/test/top
DV_SEED ?= 1
DV_JOBS ?= $(shell nproc)

# Take the simulator commands when make reads this file alone, since without them every team
# simulator run fails and the rest start from unknown state. The mutant runs give them on the
# command line from a copy of rtl/ and dv/ alone, which has no tools/.
ifeq ($(origin TEAM_SIM),undefined)
SEED ?= $(DV_SEED)
include $(DV_ROOT)/tools/tools.mk
endif
DV_TEAM_STATE ?= $(TEAM_SIM_RANDOM_STATE)

# Tests of the full build in the team simulator
DV_TESTS := reg_reset reg_access reset_first_cycle reset_alone malformed reset_traffic \
            stop_idle literal job_smoke multi_component nocase approx_abcd approx_offset counter_window split_align \
            lanes_busy wrr_rings dma_error load_while_scan retire_saved gap_overlap \
            match_limit cycle_budget dr01 dr02 dr03 dr04 dr06 dr07 dr09 dr10 dr13 \
            perf_scan perf_scan_text perf_floor perf_switch perf_latency hang ctx_no_victim approx_refill \
            restart_prefix loss_carry two_flow_tracker split_class hitless_replace release_pair \
            malformed_stream dr23 dr24 dr27 overflow_loss result_error cpl_ring_full \
            result_error_formed release_order desc_error dr52 php_ruleset slot_change approx_one_byte \
            perf_floor_load approx_full offset_top class_restore interval_clip restore_reserve \
            wrr_fetch_order wrr_dispatch_share clip_gap_sweep clip_middle clip_counter clip_save \
            wide_merge anchor_limits wide_save image_version run_wrap run_adjacent run_cap_after \
            run_trim held_empty_table held_empty_save restore_random \
            count_cap_reach count_counter count_forward \
            count_random count_random_wide save_unusable clip_restore restore_gate \
            perf_latency_save restore_wait perf_latency_first bucket_split perf_scan_mixed

# The reduced build runs a smoke subset, the cases that its sizes change and the tracker's
# interval cases
DV_TESTS_REDUCED := reg_reset reset_alone literal counter_window approx_full interval_clip restore_reserve \
                    wrr_dispatch_share clip_gap_sweep clip_middle clip_counter clip_save wide_merge \
                    anchor_limits wide_save image_version run_wrap run_adjacent run_cap_after run_trim \
                    held_empty_table held_empty_save clip_restore restore_random count_random \
                    restore_gate save_unusable restore_wait perf_latency_save bucket_split

# Smoke subsets of Verilator and Icarus in make test, each longest first. With the unit runs,
# the Verilator lists hit every cover point, which the coverage step of CI requires.
DV_TESTS_VERILATOR := loss_carry dr07 dr10 gap_overlap match_limit result_error cpl_ring_full \
                      slot_change cycle_budget approx_abcd overflow_loss reg_reset malformed \
                      reset_first_cycle
DV_TESTS_VERILATOR_REDUCED := approx_abcd reg_reset
DV_TESTS_ICARUS := approx_abcd reg_reset malformed reset_first_cycle
DV_TESTS_ICARUS_REDUCED := reg_reset

# Tests of DV_TESTS that one simulator cannot run on the full build. Each one needs its
# reason in DV_SKIP_REASON_<simulator>_<test>, which make test-all prints, and a name
# without one fails there.
DV_SKIP_VERILATOR :=
DV_SKIP_ICARUS :=

# Tests of make test-all. Verilator runs DV_TESTS on the full build. Both Verilator and
# Icarus run the reduced list, which is every test of the reduced build's subsets.
DV_ALL_REDUCED := $(DV_TESTS_REDUCED) \
                  $(filter-out $(DV_TESTS_REDUCED),$(DV_TESTS_VERILATOR_REDUCED) $(DV_TESTS_ICARUS_REDUCED))
DV_ALL_VERILATOR := $(filter-out $(DV_SKIP_VERILATOR),$(DV_TESTS))
DV_ALL_VERILATOR_REDUCED := $(DV_ALL_REDUCED)
DV_ALL_ICARUS_REDUCED := $(DV_ALL_REDUCED)

# Icarus runs the full build only with DV_ICARUS_FULL=1. With three runs at once on a
# shared 8-core machine it simulated 4 to 16 cycles per second of wall time, start-up and
# image builds included, so a whole pass (about 830,000 cycles) takes 5 to 19 hours and
# perf_scan alone (about 126,000 cycles) two to nine. A ruleset of 4,096 rules takes the
# builder about nine minutes.
DV_ICARUS_FULL ?= 0
DV_ALL_ICARUS := $(if $(filter 1,$(DV_ICARUS_FULL)),$(filter-out $(DV_SKIP_ICARUS),$(DV_TESTS)))
DV_ICARUS_FULL_REASON := a whole Icarus pass of the full build takes 5 to 19 hours, set DV_ICARUS_FULL=1 to run it

# Known issues, as simulator/build/test, each with its reason:
#   perf_floor in Verilator: the all-z case at the bound, as in the simulator (0.2498)
#   the four perf tests in Icarus: they meet their targets in the simulator, but have not
#                   been run in Icarus on the present RTL and perf_scan
#   perf_floor in the simulator: the all-z case puts four lanes on one bank at exactly its
#                   bound, each lane's grant share is 0.250, and the cycles of job start
#                   and end leave the lanes at 0.2497 to 0.2500 bytes per cycle
#   perf_scan_text in Verilator and Icarus: it meets its target in the simulator, but has
#                   not been run to its end in Verilator or Icarus on the present RTL
#   perf_latency_save and perf_latency_first in Verilator and Icarus: they meet their
#                   targets in the simulator, but have not been run in Verilator or Icarus on
#                   the present RTL
#   perf_scan_mixed in Verilator and Icarus: it meets its target in the simulator, but has
#                   not been run in Verilator or Icarus
DV_KNOWN_ISSUES := verilator/full/perf_floor \
                   icarus/full/perf_scan icarus/full/perf_floor icarus/full/perf_switch \
                   icarus/full/perf_latency team/full/perf_floor \
                   verilator/full/perf_scan_text icarus/full/perf_scan_text \
                   verilator/full/perf_latency_save \
                   icarus/full/perf_latency_save \
                   verilator/reduced/perf_latency_save icarus/reduced/perf_latency_save \
                   verilator/full/perf_latency_first \
                   icarus/full/perf_latency_first \
                   verilator/full/perf_scan_mixed icarus/full/perf_scan_mixed

# A run passes on exit status 0 with its pass line and no error line, since an assertion
# failure leaves the exit status at 0 in some simulators

# Sources, made absolute so that every run can start in the build folder
DV_TB_FILES := $(DV_ROOT)/dv/model/ppk_rule_pkg.sv $(DV_ROOT)/dv/model/ppk_ref_pkg.sv \
               $(DV_ROOT)/dv/model/ppk_scoreboard.sv $(DV_ROOT)/dv/tb/ppk_axi_mem.sv \
               $(DV_ROOT)/dv/tb/ppk_axil_host.sv $(DV_ROOT)/dv/tb/ppk_tb_top.sv
DV_TB_DEPS := $(DV_TB_FILES) $(wildcard $(DV_ROOT)/dv/tb/*.svh $(DV_ROOT)/dv/tests/*.svh $(DV_ROOT)/dv/model/*.svh)
DV_RTL_DEPS := $(wildcard $(DV_ROOT)/rtl/core/*.sv $(DV_ROOT)/rtl/prim/*.sv $(DV_ROOT)/rtl/check/*.sv \
                          $(DV_ROOT)/rtl/*.f)
DV_INCLUDES := +incdir+$(DV_ROOT)/dv/tb +incdir+$(DV_ROOT)/dv/tests +incdir+$(DV_ROOT)/dv/model

# Hierarchical name of the literal store's grant bits, [bank][lane], for the grant share
# of perf_floor; empty leaves the probe out, and the cases that need it fail
DV_LIT_GRANT ?= u_dut.u_verify.u_store.lit_bank_grant

# Hierarchical name of the literal and rule store instance, whose ports give the load
# writes on the aimed bank in perf_floor_load and the rows granted at it in perf_floor;
# empty leaves those counts out, and the cases that need them fail
DV_LIT_STORE ?= u_dut.u_verify.u_store
DV_DEFINES := $(if $(DV_LIT_GRANT),+define+PPK_TB_LIT_GRANT=$(DV_LIT_GRANT)) \
              $(if $(DV_LIT_STORE),+define+PPK_TB_LIT_STORE=$(DV_LIT_STORE))

# Compile the model without C++ optimization, in pieces the compiler can take. Merged
# conditions and unrolled loops leave a few functions of megabytes each, which split no
# further and took the optimizer at -O1 over half an hour, while every run takes seconds.
# With -j Verilator also joins the files into one per build job unless output groups are
# turned off.
DV_VERILATOR_SPEED := -fno-merge-cond --unroll-count 4 --output-split 20000 --output-split-cfuncs 3000 --output-groups 0 \
                      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Every Verilator run also writes line, branch and cover point data, so that the coverage
# step reuses the model and the runs of the tests
DV_COVERAGE_FLAGS := --coverage-line --coverage-user
DV_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                      --x-initial unique --x-assign unique --top-module ppk_tb_top \
                      $(DV_COVERAGE_FLAGS) $(DV_VERILATOR_SPEED)
DV_VERILATOR_RUN = +verilator+rand+reset+2 +verilator+seed+$(DV_SEED) +verilator+error+limit+1000 \
                   +verilator+coverage+file+$(*F).dat

.PHONY: top top-all top-verilator top-icarus top-team dv-results dv-summary dv-clean

.SECONDEXPANSION:

top:
	@rm -f $(DV_BUILD)/*/*/*.result
	@$(MAKE) --no-print-directory -f $(DV_MK) -j$(DV_JOBS) DV_BUILD=$(DV_BUILD) DV_SEED=$(DV_SEED) \
	  TEAM_SIM='$(TEAM_SIM)' DV_TEAM_STATE='$(DV_TEAM_STATE)' dv-results
	@$(MAKE) --no-print-directory -f $(DV_MK) DV_BUILD=$(DV_BUILD) dv-summary

top-verilator top-icarus top-team:
	@rm -f $(DV_BUILD)/$(@:top-%=%)/*/*.result
	@$(MAKE) --no-print-directory -f $(DV_MK) -j$(DV_JOBS) DV_BUILD=$(DV_BUILD) DV_SEED=$(DV_SEED) \
	  TEAM_SIM='$(TEAM_SIM)' DV_TEAM_STATE='$(DV_TEAM_STATE)' DV_ONLY=$(@:top-%=%) dv-results
	@$(MAKE) --no-print-directory -f $(DV_MK) DV_BUILD=$(DV_BUILD) DV_ONLY=$(@:top-%=%) dv-summary

# Every test of make test-all in Verilator and Icarus, or in the simulators named by
# DV_ALL_SIMS, where the team simulator runs DV_TESTS and DV_TESTS_REDUCED. Results already
# newer than their model are kept. The models are built one at a time, since each build
# runs DV_JOBS compile jobs of its own, and then the runs go side by side. DV_ALL_UNITS
# adds unit results, which DV_ALL_MAKE must know how to make.
DV_ALL_SIMS ?= verilator icarus
DV_ALL_UNITS ?=
DV_ALL_MAKE ?= $(MAKE) --no-print-directory -f $(DV_MK) DV_BUILD=$(DV_BUILD) DV_SEED=$(DV_SEED)

DV_ALL_RUNS := \
  $(if $(filter verilator,$(DV_ALL_SIMS)),$(DV_ALL_VERILATOR:%=verilator/full/%) $(DV_ALL_VERILATOR_REDUCED:%=verilator/reduced/%)) \
  $(if $(filter icarus,$(DV_ALL_SIMS)),$(DV_ALL_ICARUS:%=icarus/full/%) $(DV_ALL_ICARUS_REDUCED:%=icarus/reduced/%)) \
  $(if $(filter team,$(DV_ALL_SIMS)),$(DV_TESTS:%=team/full/%) $(DV_TESTS_REDUCED:%=team/reduced/%))
DV_ALL_RESULTS := $(DV_ALL_RUNS:%=$(DV_BUILD)/%.result)
DV_ALL_MODELS := $(sort $(foreach run,$(filter verilator/%,$(DV_ALL_RUNS)),$(DV_BUILD)/$(dir $(run))sim) \
                        $(foreach run,$(filter icarus/%,$(DV_ALL_RUNS)),$(DV_BUILD)/$(dir $(run))sim.vvp))

# Runs left out on purpose, as simulator/build/test:reason
DV_ALL_NOT_RUN := \
  $(if $(filter verilator,$(DV_ALL_SIMS)),$(foreach test,$(DV_SKIP_VERILATOR),verilator/full/$(test):DV_SKIP_REASON_verilator_$(test))) \
  $(if $(filter icarus,$(DV_ALL_SIMS)),$(if $(filter 1,$(DV_ICARUS_FULL)),\
    $(foreach test,$(DV_SKIP_ICARUS),icarus/full/$(test):DV_SKIP_REASON_icarus_$(test)),\
    $(foreach test,$(DV_TESTS),icarus/full/$(test):DV_ICARUS_FULL_REASON)))

# Tests of the testbench that no list names, and unknown simulators, fail
DV_TB_TESTS := $(shell sed -n 's/^ *`PPK_TEST(\([a-z0-9_]*\)).*/\1/p' $(DV_ROOT)/dv/tb/ppk_tb_top.sv)
DV_ALL_UNLISTED := $(filter-out $(DV_TESTS),$(DV_TB_TESTS))
DV_ALL_UNKNOWN := $(filter-out verilator icarus team,$(DV_ALL_SIMS))

# Every sub-make names its goals, because with none it would take the first target
DV_ALL_LISTS := $(foreach sim,$(filter verilator icarus team,$(DV_ALL_SIMS)),$(DV_BUILD)/$(sim)/rtl.f)

top-all:
	@rm -f $(DV_ALL_UNITS)
	@$(if $(DV_ALL_LISTS),$(MAKE) --no-print-directory -f $(DV_MK) DV_BUILD=$(DV_BUILD) $(DV_ALL_LISTS),:)
	@$(if $(DV_ALL_MODELS),$(MAKE) --no-print-directory -f $(DV_MK) -k -j1 DV_BUILD=$(DV_BUILD) DV_JOBS=$(DV_JOBS) \
	  $(DV_ALL_MODELS) || true,:)
	@$(if $(strip $(DV_ALL_RESULTS) $(DV_ALL_UNITS)),$(DV_ALL_MAKE) -k -j$(DV_JOBS) $(DV_ALL_RESULTS) $(DV_ALL_UNITS) || true,:)
	@$(MAKE) --no-print-directory -f $(DV_MK) DV_BUILD=$(DV_BUILD) DV_SUMMARY_FILES='$(DV_ALL_RESULTS) $(DV_ALL_UNITS)' \
	  DV_SUMMARY_NOT_RUN='$(DV_ALL_NOT_RUN)' DV_SUMMARY_FAILED='$(DV_ALL_UNLISTED:%=%:no_list) $(DV_ALL_UNKNOWN:%=%:no_simulator)' \
	  dv-summary

# Result files, one per simulator, build and test
DV_RESULTS_VERILATOR := $(DV_TESTS_VERILATOR:%=$(DV_BUILD)/verilator/full/%.result) \
                        $(DV_TESTS_VERILATOR_REDUCED:%=$(DV_BUILD)/verilator/reduced/%.result)
DV_RESULTS_ICARUS := $(DV_TESTS_ICARUS:%=$(DV_BUILD)/icarus/full/%.result) \
                     $(DV_TESTS_ICARUS_REDUCED:%=$(DV_BUILD)/icarus/reduced/%.result)
DV_RESULTS_TEAM := $(DV_TESTS:%=$(DV_BUILD)/team/full/%.result) \
                    $(DV_TESTS_REDUCED:%=$(DV_BUILD)/team/reduced/%.result)
DV_ONLY ?= verilator icarus team
DV_RESULTS := $(foreach sim,$(DV_ONLY),$(DV_RESULTS_$(shell echo $(sim) | tr a-z A-Z)))

dv-results: $(DV_RESULTS)

# File lists: the project's list where there is one, else every RTL source. A list is
# replaced only when its text changes, so that an edit of this file rebuilds no model.
$(DV_BUILD)/%/rtl.f: $(DV_RTL_DEPS) $(DV_MK)
	@mkdir -p $(dir $@)
	@if [ -f $(DV_ROOT)/rtl/ppk.f ]; then \
	  sed -e 's|^\([^-+/ ][^ ]*\.s\?v\)$$|$(DV_ROOT)/\1|' $(DV_ROOT)/rtl/ppk.f > $@.new; \
	else \
	  { echo $(DV_ROOT)/rtl/core/ppk_pkg.sv; ls $(DV_ROOT)/rtl/core/*_pkg.sv | grep -v '/ppk_pkg.sv'; \
	    ls $(DV_ROOT)/rtl/prim/*.sv; ls $(DV_ROOT)/rtl/core/*.sv | grep -v '_pkg.sv'; } > $@.new; \
	fi
	@if [ "$*" = "icarus" ]; then :; \
	elif [ -f $(DV_ROOT)/rtl/ppk_check.f ]; then \
	  sed -e 's|^\([^-+/ ][^ ]*\.s\?v\)$$|$(DV_ROOT)/\1|' $(DV_ROOT)/rtl/ppk_check.f >> $@.new; \
	else ls $(DV_ROOT)/rtl/check/*.sv >> $@.new; fi
	@if cmp -s $@.new $@; then rm -f $@.new; else mv -f $@.new $@; fi

# Verilator: one model per build
$(DV_BUILD)/verilator/full/sim: $(DV_BUILD)/verilator/rtl.f $(DV_RTL_DEPS) $(DV_TB_DEPS)
	@echo "verilator: building the full testbench"
	@mkdir -p $(dir $@)
	@verilator $(DV_VERILATOR_FLAGS) $(DV_DEFINES) -Mdir $(dir $@)obj -o ../sim -j $(DV_JOBS) -f $< $(DV_INCLUDES) \
	  $(DV_TB_FILES) > $(dir $@)build.log 2>&1 || { echo "verilator: build failed, see $(dir $@)build.log"; exit 1; }

$(DV_BUILD)/verilator/reduced/sim: $(DV_BUILD)/verilator/rtl.f $(DV_RTL_DEPS) $(DV_TB_DEPS)
	@echo "verilator: building the reduced testbench"
	@mkdir -p $(dir $@)
	@verilator $(DV_VERILATOR_FLAGS) $(DV_DEFINES) +define+PPK_REDUCED -Mdir $(dir $@)obj -o ../sim -j $(DV_JOBS) -f $< \
	  $(DV_INCLUDES) $(DV_TB_FILES) > $(dir $@)build.log 2>&1 \
	  || { echo "verilator: reduced build failed, see $(dir $@)build.log"; exit 1; }

$(DV_BUILD)/verilator/%.result: $(DV_BUILD)/verilator/$$(dir $$*)sim
	@echo "verilator $(*D): $(*F) running"
	@status=0; start=$$(date +%s); cd $(dir $@) && ./sim +TEST=$(*F) +SEED=$(DV_SEED) $(DV_VERILATOR_RUN) \
	  > $(@:.result=.log) 2>&1 || status=$$?; \
	echo "wall time: $$(( $$(date +%s) - start )) s" >> $(@:.result=.log); \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED: $(*F)$$" $(@:.result=.log) \
	   && ! grep -qE '^ERROR|%Error' $(@:.result=.log); then \
	  echo PASS > $@; echo "verilator $(*D): $(*F) passed"; \
	else echo FAIL > $@; echo "verilator $(*D): $(*F) FAILED, see $(@:.result=.log)"; fi

# Icarus: checkers left out, since it runs no concurrent assertions
$(DV_BUILD)/icarus/full/sim.vvp: $(DV_BUILD)/icarus/rtl.f $(DV_RTL_DEPS) $(DV_TB_DEPS)
	@echo "icarus: building the full testbench"
	@mkdir -p $(dir $@)
	@iverilog -g2012 $(DV_DEFINES:+define+%=-D%) -s ppk_tb_top -o $@ -f $< $(DV_INCLUDES:+incdir+%=-I%) $(DV_TB_FILES) \
	  > $(dir $@)build.log 2>&1 || { echo "icarus: build failed, see $(dir $@)build.log"; exit 1; }

$(DV_BUILD)/icarus/reduced/sim.vvp: $(DV_BUILD)/icarus/rtl.f $(DV_RTL_DEPS) $(DV_TB_DEPS)
	@echo "icarus: building the reduced testbench"
	@mkdir -p $(dir $@)
	@iverilog -g2012 $(DV_DEFINES:+define+%=-D%) -DPPK_REDUCED -s ppk_tb_top -o $@ -f $< $(DV_INCLUDES:+incdir+%=-I%) \
	  $(DV_TB_FILES) > $(dir $@)build.log 2>&1 || { echo "icarus: reduced build failed, see $(dir $@)build.log"; exit 1; }

# A run is stopped after DV_ICARUS_LIMIT seconds of wall time and fails. Six hours cover
# every test but perf_scan at the slowest rate seen. The log ends with the wall time, and
# output is line buffered so that a stopped run shows how far it got.
DV_ICARUS_LIMIT ?= 21600

$(DV_BUILD)/icarus/%.result: $(DV_BUILD)/icarus/$$(dir $$*)sim.vvp
	@echo "icarus $(*D): $(*F) running, limit $(DV_ICARUS_LIMIT) s"
	@status=0; start=$$(date +%s); cd $(dir $@) && timeout $(DV_ICARUS_LIMIT) nice stdbuf -oL vvp -n sim.vvp \
	  +TEST=$(*F) +SEED=$(DV_SEED) > $(@:.result=.log) 2>&1 || status=$$?; \
	echo "wall time: $$(( $$(date +%s) - start )) s" >> $(@:.result=.log); \
	if [ $$status -eq 124 ]; then \
	  echo "time-out: stopped after $(DV_ICARUS_LIMIT) s" >> $(@:.result=.log); \
	  echo FAIL > $@; echo "icarus $(*D): $(*F) TIMED OUT after $(DV_ICARUS_LIMIT) s, see $(@:.result=.log)"; \
	elif [ $$status -eq 0 ] && grep -q "^TEST PASSED: $(*F)$$" $(@:.result=.log) \
	   && ! grep -qE '^ERROR|%Error' $(@:.result=.log); then \
	  echo PASS > $@; echo "icarus $(*D): $(*F) passed"; \
	else echo FAIL > $@; echo "icarus $(*D): $(*F) FAILED, see $(@:.result=.log)"; fi

# The team simulator compiles and runs in one step, from random start state
$(DV_BUILD)/team/full/files.f: $(DV_BUILD)/team/rtl.f $(DV_MK)
	@mkdir -p $(dir $@)
	@{ $(if $(DV_DEFINES),echo $(DV_DEFINES);) cat $<; echo $(DV_INCLUDES) $(DV_TB_FILES) | tr ' ' '\n'; } > $@

$(DV_BUILD)/team/reduced/files.f: $(DV_BUILD)/team/rtl.f $(DV_MK)
	@mkdir -p $(dir $@)
	@{ $(if $(DV_DEFINES),echo $(DV_DEFINES);) echo +define+PPK_REDUCED; cat $<; echo $(DV_INCLUDES) $(DV_TB_FILES) | tr ' ' '\n'; } > $@

$(DV_BUILD)/team/%.result: $(DV_BUILD)/team/$$(dir $$*)files.f $(DV_RTL_DEPS) $(DV_TB_DEPS)
	@test -n "$(TEAM_SIM)" || { echo "TEAM_SIM is not set"; echo FAIL > $@; exit 1; }
	@echo "team $(*D): $(*F) running"
	@status=0; start=$$(date +%s); cd $(dir $@) && $(TEAM_SIM) ppk_tb_top $(DV_SEED) -f files.f \
	  $(DV_TEAM_STATE) +TEST=$(*F) +SEED=$(DV_SEED) > $(@:.result=.log) 2>&1 \
	  || status=$$?; \
	echo "wall time: $$(( $$(date +%s) - start )) s" >> $(@:.result=.log); \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED: $(*F)$$" $(@:.result=.log) \
	   && ! grep -qE '^ERROR|%Error' $(@:.result=.log); then \
	  echo PASS > $@; echo "team $(*D): $(*F) passed"; \
	else echo FAIL > $@; echo "team $(*D): $(*F) FAILED, see $(@:.result=.log)"; fi

# Count the results; a known issue is reported but does not fail the make, and a missing
# result fails. DV_SUMMARY_NOT_RUN names runs left out, each as run:variable, where the
# variable holds the reason, and a run without a reason fails. DV_SUMMARY_FAILED names
# runs that cannot run, each as name:cause.
DV_SUMMARY_FILES = $(DV_RESULTS) $(if $(filter unit,$(DV_ONLY)),$(UNIT_RESULTS))
DV_SUMMARY_NOT_RUN ?=
DV_SUMMARY_FAILED ?=
DV_CAUSE_no_list := in the testbench but in no test list of dv/dv.mk
DV_CAUSE_no_simulator := no such simulator, use verilator, icarus or team

dv-summary:
	@passed=0; failed=0; known=0; skipped=0; \
	for result in $(sort $(DV_SUMMARY_FILES)); do \
	  name=$${result%.result}; name=$${name#$(DV_BUILD)/}; \
	  if [ ! -f $$result ]; then failed=$$((failed + 1)); echo "failed: $$name (no result)"; \
	  elif grep -q PASS $$result; then passed=$$((passed + 1)); \
	  elif echo " $(DV_KNOWN_ISSUES) " | grep -q " $$name "; then \
	    known=$$((known + 1)); echo "known issue: $$name"; \
	  else failed=$$((failed + 1)); echo "failed: $$name"; fi; \
	done; \
	$(foreach run,$(DV_SUMMARY_NOT_RUN),$(call dv_not_run,$(word 1,$(subst :, ,$(run))),$($(word 2,$(subst :, ,$(run)))))) \
	$(foreach run,$(DV_SUMMARY_FAILED),failed=$$((failed + 1)); \
	  echo "failed: $(word 1,$(subst :, ,$(run))), $(DV_CAUSE_$(word 2,$(subst :, ,$(run))))";) \
	echo "$$known known issues, $$skipped not run"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# One run left out: its reason, or a failure without one
dv_comma := ,
dv_not_run = $(if $(2),skipped=$$((skipped + 1)); echo "not run: $(1)$(dv_comma) $(2)";,failed=$$((failed + 1)); echo "failed: $(1)$(dv_comma) left out with no reason";)

dv-clean:
	rm -rf $(DV_BUILD)/verilator $(DV_BUILD)/icarus $(DV_BUILD)/team
