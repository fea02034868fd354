ELAB_TARGETS := $(foreach top,$(DESIGN_TOPS) kb_lib_top,elab-$(top))

.PHONY: $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)

elab-kb_lib_top:
	@$(SYNTH_ELAB) kb_lib_top $(BUILD)/elab/kb_lib_top.rpt rtl/lib/macros/macros.f \
	  rtl/kb_pkg.sv rtl/lib/kb_lib.f syn/kb_lib_top.sv

define kb_elab_rule
elab-$(1):
	@$(SYNTH_ELAB) $(1) $(BUILD)/elab/$(1).rpt rtl/lib/macros/macros.f rtl/$(1).f
endef

$(foreach top,$(DESIGN_TOPS),$(eval $(call kb_elab_rule,$(top))))
