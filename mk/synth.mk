SYNTH_SDC := syn/kb_top.sdc

# an area report whose sampler share is over the target, which the area check must refuse
SAMPLER_AREA_OVER := dv/tests/cases/sampler_area_over.rpt

.PHONY: synth-lib

synth:
	@[[ -f rtl/kb_top.f ]] || { echo "synth: rtl/kb_top.f does not exist"; false; }
	@status=0; python3 syn/area_share.py $(SAMPLER_AREA_OVER) > /dev/null || status=$$?; \
	  [[ $$status == 3 ]] || { echo "synth: the area check did not refuse $(SAMPLER_AREA_OVER)"; false; }
	@$(SYNTH_RUN) kb_top $(SYNTH_SDC) $(BUILD)/synth rtl/kb_top.f rtl/lib/macros/macros.f
	@python3 syn/area_share.py $(BUILD)/synth/area.rpt
	@python3 syn/timing_check.py $(BUILD)/synth/timing.rpt
	@python3 syn/ram_check.py --rams $(BUILD)/synth/rams.rpt --spec doc/interface.rst

synth-lib:
	@$(SYNTH_RUN) kb_lib_top $(SYNTH_SDC) $(BUILD)/synth-lib $(LIB_BUILD)

include mk/pnr.mk
include mk/eq.mk
