# Each routed unit of make pnr is proved against its RTL again, from the synthesis run and the
# routed netlist that make pnr left. A unit that has not been laid out fails.
EQ_TARGETS := $(addprefix eq-,$(PNR_BLOCKS))

.PHONY: eq $(EQ_TARGETS)

eq:
	-@$(MAKE) --no-print-directory -k $(EQ_TARGETS)
	@python3 syn/pnr_report.py eq-summary --dir $(BUILD)/eq --out $(BUILD)/eq/summary.rpt \
	  $(PNR_BLOCKS)

$(EQ_TARGETS): eq-%:
	@mkdir -p $(BUILD)/eq/$*
	@$(EQ_RUN) $* $(BUILD)/eq/$* $(BUILD)/pnr/$*/synth \
	  $(BUILD)/pnr/$*/flow/results/asap7/$*/base/6_final.v
