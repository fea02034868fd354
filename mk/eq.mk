# Each block's synthesis netlist is proved against its RTL. make pnr proves the routed
# netlists the same way.
EQ_TARGETS := $(addprefix eq-,$(PNR_BLOCKS))

.PHONY: eq $(EQ_TARGETS)

eq:
	-@$(MAKE) --no-print-directory -k $(EQ_TARGETS)
	@python3 syn/pnr_report.py eq-summary --dir $(BUILD)/eq --out $(BUILD)/eq/summary.rpt \
	  $(PNR_BLOCKS)

$(EQ_TARGETS): eq-%:
	@mkdir -p $(BUILD)/eq/$*
	@KB_SYNTH_EQ=1 $(SYNTH_RUN) $* $(SYNTH_SDC) $(BUILD)/eq/$*/synth rtl/lib/macros/macros.f \
	  $(KB_DESIGN_FILES) > $(BUILD)/eq/$*/synth.txt
	@$(EQ_RUN) $* $(BUILD)/eq/$*/proof $(BUILD)/eq/$*/synth
