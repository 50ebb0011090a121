# Layout of the reduced build

PNR_BUILD ?= $(BUILD)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_RESULTS = $(PNR_BUILD)/flow/results/asap7/ppk_top_reduced/base
PNR_REPORTS = $(PNR_BUILD)/flow/reports/asap7/ppk_top_reduced/base

.PHONY: pnr-synth pnr-layout pnr-equiv

pnr: pnr-synth
	@$(MAKE) --no-print-directory pnr-layout
	@$(MAKE) --no-print-directory pnr-equiv

pnr-synth:
	@mkdir -p $(PNR_BUILD)/synth
	@echo "pnr: synthesis of the reduced build, log in $(PNR_BUILD)/synth/synth.log"
	$(PNR_SYNTH) $(RTL_F) $(PNR_BUILD)/synth PPK_REDUCED > $(PNR_BUILD)/synth/synth.log 2>&1
	@grep -E "^(wns|worst slack)" $(PNR_BUILD)/synth/synth.log

# Lay out the netlist, resuming after the last finished step, then read the figures
pnr-layout:
	@status=0; $(PNR_LAYOUT) $(PNR_CONFIG) $(PNR_BUILD)/synth/ppk_top.v $(PNR_BUILD) || status=$$?; \
	  syn/pnr/layout_figures.sh $(PNR_REPORTS) || status=1; exit $$status

pnr-equiv:
	$(PNR_EQUIV) $(RTL_F) $(PNR_RESULTS)/6_final.v $(PNR_BUILD)/synth/stages $(PNR_BUILD)/equiv PPK_REDUCED
