MUTANT_TABLE ?= dv/mutants/mutants.csv
MUTANT_WAIVERS ?= dv/mutants/waivers.csv
MUTANT_JOBS ?= $(NPROC)
MUTANT_TIMEOUT ?= 900

MUTANT_TARGETS += mutants-table

.PHONY: mutants-table

mutants-table:
	@mkdir -p $(BUILD)/logs
	@python3 dv/mutants/run.py --table $(MUTANT_TABLE) --waivers $(MUTANT_WAIVERS) \
	  --work $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --build $(BUILD) \
	  2>&1 | tee $(BUILD)/logs/mutants.log

# One test of the top-level testbench, test-top-one-NAME running +test=NAME, for the mutant
# runs. It runs the model of make test, so a mutant run starts from the objects of the CI build
# and recompiles only the generated files that the mutant changed.
TOP_ONE_DIR = $(BUILD)/test-top-one

test-top-one-%: top-model
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/$@.log
	@$(BUILD)/top-model/obj/sim $(VERILATOR_RUN_FLAGS) +test=$* +case_dir=$(TOP_ONE_DIR)/cases 2>&1 \
	  | tee $(BUILD)/logs/$@.log
	@$(call kb_check_log,$@)
