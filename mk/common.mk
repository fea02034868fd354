VERILATOR ?= verilator
SLANG ?= slang

LINT_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS := rtl/lint/slang.f

# Xs from the RAM models and unknown assignments become random values, and every flop
# starts random, so a test sees no state that it did not set up.
VERILATOR_SIM_FLAGS := --timing --assert -Wall $(LINT_WAIVERS) --x-assign unique \
  --x-initial unique -j $(NPROC)
VERILATOR_RUN_FLAGS = +verilator+seed+$(SEED) +verilator+rand+reset+2

# $(call kb_check_log,NAME): the last closing line of the test's log shows no failure
kb_check_log = python3 mk/summary.py --check $(BUILD)/logs/$(1).log

# $(eval $(call kb_verilator_test,NAME,TOP,FILE_LISTS,SOURCES,OPTIONS,RUN_ARGUMENTS))
define kb_verilator_test
TEST_TARGETS += $(1)
.PHONY: $(1)
$(1):
	@mkdir -p $(BUILD)/logs $(BUILD)/$(1)
	@rm -f $(BUILD)/logs/$(1).log
	@echo "verilator $(1)"
	@$(VERILATOR) --binary $(VERILATOR_SIM_FLAGS) --top-module $(2) \
	  $(addprefix -f ,$(3)) $(4) $(5) --Mdir $(BUILD)/$(1)/obj -o sim \
	  > $(BUILD)/logs/$(1).build.log 2>&1 || { tail -n 40 $(BUILD)/logs/$(1).build.log; false; }
	@$(BUILD)/$(1)/obj/sim $(VERILATOR_RUN_FLAGS) $(6) 2>&1 | tee $(BUILD)/logs/$(1).log
	@$(call kb_check_log,$(1))
endef

# $(eval $(call kb_verilator_harness_test,NAME,TOP,FILE_LISTS,SOURCES_AND_CPP,OPTIONS,RUN_ARGUMENTS))
define kb_verilator_harness_test
TEST_TARGETS += $(1)
.PHONY: $(1)
$(1):
	@mkdir -p $(BUILD)/logs $(BUILD)/$(1)
	@rm -f $(BUILD)/logs/$(1).log
	@echo "verilator $(1)"
	@$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) --top-module $(2) \
	  $(addprefix -f ,$(3)) $(4) $(5) --Mdir $(BUILD)/$(1)/obj -o sim \
	  > $(BUILD)/logs/$(1).build.log 2>&1 || { tail -n 40 $(BUILD)/logs/$(1).build.log; false; }
	@$(BUILD)/$(1)/obj/sim $(VERILATOR_RUN_FLAGS) $(6) 2>&1 | tee $(BUILD)/logs/$(1).log
	@$(call kb_check_log,$(1))
endef
