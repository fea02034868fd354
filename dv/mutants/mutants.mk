MUTANT_TABLE ?= dv/mutants/mutants.csv
MUTANT_WAIVERS ?= dv/mutants/waivers.csv
MUTANT_JOBS ?= $(NPROC)
MUTANT_TIMEOUT ?= 900

MUTANT_TARGETS += mutants-table

.PHONY: mutants-table

mutants-table:
	@mkdir -p $(BUILD)/logs
	@python3 dv/mutants/run.py --table $(MUTANT_TABLE) --waivers $(MUTANT_WAIVERS) \
	  --work $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --prebuilt $(BUILD) \
	  2>&1 | tee $(BUILD)/logs/mutants.log

# One test of the top-level testbench, test-top-one-NAME running +test=NAME, for the mutant
# runs. The binary is shared by every such target and is compiled with less optimization,
# because a mutant run compiles much more than it simulates.
TOP_ONE_DIR = $(BUILD)/test-top-one
TOP_ONE_OPTIONS := -CFLAGS -I$(CURDIR)/dv/harness -CFLAGS -I$(CURDIR)/dv/model \
  -CFLAGS -I$(CURDIR)/dv/tests -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
  -MAKEFLAGS OPT_GLOBAL=-O1

.PHONY: test-top-one-binary

test-top-one-binary:
	@mkdir -p $(BUILD)/logs
	@echo "verilator test-top-one"
	@$(call kb_verilate,test-top-one,kb_top,--cc --exe $(VERILATOR_SIM_FLAGS) --top-module kb_top \
	  $(addprefix -f ,$(TOP_TB_LISTS)) $(TOP_TB_SOURCES) $(TOP_ONE_OPTIONS))

test-top-one-%: test-top-one-binary
	@rm -f $(BUILD)/logs/$@.log
	@$(TOP_ONE_DIR)/obj/sim $(VERILATOR_RUN_FLAGS) +test=$* +case_dir=$(TOP_ONE_DIR)/cases 2>&1 \
	  | tee $(BUILD)/logs/$@.log
	@$(call kb_check_log,$@)
