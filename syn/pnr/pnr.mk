# Layout of the reduced build

PNR_BUILD ?= $(BUILD)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_RESULTS = $(PNR_BUILD)/flow/results/asap7/ppk_top_reduced/base

pnr:
	@mkdir -p $(PNR_BUILD)/synth
	@echo "pnr: synthesis of the reduced build, log in $(PNR_BUILD)/synth/synth.log"
	$(PNR_SYNTH) $(RTL_F) $(PNR_BUILD)/synth PPK_REDUCED > $(PNR_BUILD)/synth/synth.log 2>&1
	@grep -E "^(wns|worst slack)" $(PNR_BUILD)/synth/synth.log

	$(PNR_LAYOUT) $(PNR_CONFIG) $(PNR_BUILD)/synth/ppk_top.v $(PNR_BUILD)

	$(PNR_EQUIV) $(RTL_F) $(PNR_RESULTS)/6_final.v $(PNR_BUILD)/synth/stages $(PNR_BUILD)/equiv PPK_REDUCED
