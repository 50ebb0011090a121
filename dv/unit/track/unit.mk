# Tracker unit test, run from a build folder
#   make -f <repo>/dv/unit/track/unit.mk [verilator|icarus|team|team-small-gap|team-restore-band|team-restore-gate|team-prev-save-late|lint] [SEED=n]

ROOT  ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(abspath $(ROOT)/../build/track)
SEED  ?= 1
VERILATOR_COVERAGE ?=
DEFS  ?= -DPPK_REDUCED
TEAM_SIM ?= $(ROOT)/tools/team_sim.sh
TEAM_PLUSARGS ?=

RTL := $(ROOT)/rtl/core/ppk_pkg.sv \
       $(ROOT)/rtl/core/ppk_track_pkg.sv \
       $(ROOT)/rtl/prim/ppk_fifo.sv \
       $(ROOT)/rtl/core/ppk_track_interval.sv \
       $(ROOT)/rtl/core/ppk_track_update.sv \
       $(ROOT)/rtl/core/ppk_track_table.sv \
       $(ROOT)/rtl/core/ppk_track_link.sv \
       $(ROOT)/rtl/core/ppk_track_class.sv \
       $(ROOT)/rtl/core/ppk_track_save.sv \
       $(ROOT)/rtl/core/ppk_track_sched.sv \
       $(ROOT)/rtl/core/ppk_track_stages.sv \
       $(ROOT)/rtl/core/ppk_track_alloc.sv \
       $(ROOT)/rtl/core/ppk_track.sv

CHECK := $(ROOT)/rtl/check/ppk_handshake_check.sv \
         $(ROOT)/rtl/check/ppk_track_check.sv \
         $(ROOT)/rtl/check/ppk_track_bind.sv \
         $(ROOT)/rtl/check/ppk_track_save_check.sv \
         $(ROOT)/rtl/check/ppk_track_save_bind.sv

TB := $(ROOT)/dv/unit/track/tb_ppk_track.sv

.PHONY: all lint verilator icarus team team-small-gap team-restore-band team-restore-gate \
  team-restore-gate-full team-prev-save-late clean

all: lint verilator icarus

lint:
	verilator --lint-only -Wall $(ROOT)/dv/unit/track/lint.vlt $(RTL) --top-module ppk_track
	verilator --lint-only -Wall -DPPK_REDUCED $(ROOT)/dv/unit/track/lint.vlt $(RTL) \
	  --top-module ppk_track

$(BUILD)/obj_dir/Vtb_ppk_track: $(RTL) $(CHECK) $(TB)
	verilator --binary $(VERILATOR_COVERAGE) --assert --unroll-count 4 --timing $(DEFS) -Wno-fatal -Wno-lint -Wno-style \
	  --Mdir $(BUILD)/obj_dir --top-module tb_ppk_track $(RTL) $(CHECK) $(TB)

verilator: $(BUILD)/obj_dir/Vtb_ppk_track
	$(BUILD)/obj_dir/Vtb_ppk_track +seed=$(SEED) | tee $(BUILD)/verilator.log
	@grep -q " 0 failed" $(BUILD)/verilator.log

$(BUILD)/tb.vvp: $(RTL) $(TB)
	rm -f $@
	iverilog -g2012 $(DEFS) -o $@ -s tb_ppk_track $(RTL) $(TB) 2>&1 | grep -v "sorry: constant selects" || true
	@test -f $@

icarus: $(BUILD)/tb.vvp
	vvp -n $(BUILD)/tb.vvp +seed=$(SEED) | tee $(BUILD)/icarus.log
	@grep -q " 0 failed" $(BUILD)/icarus.log

team:
	mkdir -p $(BUILD)
	printf '%s\n' $(RTL) $(CHECK) > $(BUILD)/track.f
	cd $(BUILD) && $(TEAM_SIM) tb_ppk_track $(SEED) $(DEFS) -f track.f $(TB) +seed=$(SEED) \
	  $(TEAM_PLUSARGS) | tee $(BUILD)/team.log
	@grep -q " 0 failed" $(BUILD)/team.log
	@! grep -q "^ERROR" $(BUILD)/team.log

# Run only the intervals clipped to nothing with a small gap minimum
team-small-gap:
	$(MAKE) --no-print-directory -f $(ROOT)/dv/unit/track/unit.mk team TEAM_PLUSARGS=+small_gap_min

# Run only a job that fills its entries beside a restore of a whole save
team-restore-band:
	$(MAKE) --no-print-directory -f $(ROOT)/dv/unit/track/unit.mk team TEAM_PLUSARGS=+restore_band

# Run only the next flow's restore beside a held save, in the reduced and the full build
team-restore-gate:
	$(MAKE) --no-print-directory -f $(ROOT)/dv/unit/track/unit.mk team TEAM_PLUSARGS=+restore_gate

team-restore-gate-full:
	$(MAKE) --no-print-directory -f $(ROOT)/dv/unit/track/unit.mk team TEAM_PLUSARGS=+restore_gate \
	  DEFS=

# Run only a job that needs an entry before the save of the job before is asked for
team-prev-save-late:
	$(MAKE) --no-print-directory -f $(ROOT)/dv/unit/track/unit.mk team TEAM_PLUSARGS=+prev_save_late

clean:
	rm -rf $(BUILD)/obj_dir $(BUILD)/tb.vvp $(BUILD)/*.log
