# synthesis
SYNTH := gatesyn
SYNTH_THREADS ?= $(NPROC)
export SYNTH_THREADS
SYNTH_RUN := tools/synth.sh
SYNTH_ELAB := tools/elab.sh

# simulator
SIM := poppy
SIM_SV_FLAGS = --seed $(SEED)
SIM_HARNESS_FLAGS = --timing --assert -Wall $(LINT_WAIVERS) -j $(NPROC)

# $(call sim_random_start,MODULE): the module starts from random two-state values
sim_random_start = --two-state=random:$(SEED) --two-state-module $(1)

# equivalence and layout
EQ := eqcheck
PNR := laypnr

# $(eval $(call kb_sim_sv_test,NAME,TOP,FILE_LISTS,SOURCES,OPTIONS,RUN_ARGUMENTS))
define kb_sim_sv_test
TEST_TARGETS += $(1)
.PHONY: $(1)
$(1):
	@mkdir -p $(BUILD)/logs $(BUILD)/$(1)
	@rm -f $(BUILD)/logs/$(1).log
	@echo "simulator $(1)"
	@$(SIM) sim $(SIM_SV_FLAGS) --cache $(BUILD)/$(1)/cache --top $(2) \
	  $(addprefix -f ,$(3)) $(4) $(5) $(6) 2>&1 | tee $(BUILD)/logs/$(1).log
	@$(call kb_check_log,$(1))
endef

# $(eval $(call kb_sim_harness_test,NAME,TOP,FILE_LISTS,SOURCES_AND_CPP,OPTIONS,RUN_ARGUMENTS[,SHARDS]))
define kb_sim_harness_test
TEST_TARGETS += $(1)
.PHONY: $(1)
$(1):
	@mkdir -p $(BUILD)/logs $(BUILD)/$(1)
	@rm -f $(BUILD)/logs/$(1).log
	@echo "simulator $(1)"
	@$(SIM) verilate --cc --exe --build $(SIM_HARNESS_FLAGS) --top-module $(2) \
	  $(addprefix -f ,$(3)) $(4) $(5) --Mdir $(BUILD)/$(1)/obj -o sim \
	  > $(BUILD)/logs/$(1).build.log 2>&1 || { tail -n 40 $(BUILD)/logs/$(1).build.log; false; }
	@$(call kb_shard_runner,$(1),$(7)) $(BUILD)/$(1)/obj/sim +verilator+seed+$(SEED) $(6) 2>&1 \
	  | tee $(BUILD)/logs/$(1).log
	@$(call kb_check_log,$(1))
endef

# layout and proof scripts
PNR_RUN := tools/pnr.sh
EQ_RUN := tools/eq.sh
NETLIST_RUN := tools/netlist.sh
