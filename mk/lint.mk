# Shipped builds: the top once its list exists, else every unit list in rtl/. A list
# rtl/NAME.f builds the module NAME. Simulation lists add models and checkers.
SIM_LIST := $(if $(wildcard rtl/kb_sim.f),rtl/kb_sim.f,rtl/kb_lib_sim.f)
DESIGN_LISTS := $(if $(wildcard rtl/kb_top.f),rtl/kb_top.f,\
  $(filter-out rtl/kb_sim.f rtl/kb_lib_sim.f,$(wildcard rtl/*.f)))
DESIGN_TOPS := $(notdir $(basename $(DESIGN_LISTS)))
LIB_BUILD := rtl/kb_pkg.sv rtl/lib/kb_lib.f rtl/lib/macros/macros.f syn/kb_lib_top.sv

kb_lint_sources = $(if $(filter kb_lib_top,$(1)),rtl/kb_pkg.sv -f rtl/lib/kb_lib.f -f rtl/kb_lib_sim.f \
  syn/kb_lib_top.sv,-f rtl/$(1).f -f $(SIM_LIST))

LINT_TARGETS += $(foreach top,$(DESIGN_TOPS) kb_lib_top,lint-verilator-$(top) lint-slang-$(top))

define kb_lint_rules
.PHONY: lint-verilator-$(1) lint-slang-$(1)
lint-verilator-$(1):
	@echo "verilator lint $(1)"
	@$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module $(1) $(call kb_lint_sources,$(1))

lint-slang-$(1):
	@echo "slang $(1)"
	@mkdir -p $(BUILD)/lint
	@$(SLANG) -f $(SLANG_WAIVERS) --top $(1) $(call kb_lint_sources,$(1)) \
	  > $(BUILD)/lint/slang-$(1).log 2>&1 || { cat $(BUILD)/lint/slang-$(1).log; false; }
	@grep -q '^Build succeeded: 0 errors, 0 warnings' $(BUILD)/lint/slang-$(1).log \
	  || { cat $(BUILD)/lint/slang-$(1).log; false; }
endef

$(foreach top,$(DESIGN_TOPS) kb_lib_top,$(eval $(call kb_lint_rules,$(top))))
