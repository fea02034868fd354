MUTANT_TABLE ?= dv/mutants/mutants.csv
MUTANT_WAIVERS ?= dv/mutants/waivers.csv
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 900

MUTANT_TARGETS += mutants-table

.PHONY: mutants-table

mutants-table:
	@mkdir -p $(BUILD)/logs
	@python3 dv/mutants/run.py --table $(MUTANT_TABLE) --waivers $(MUTANT_WAIVERS) \
	  --work $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  2>&1 | tee $(BUILD)/logs/mutants.log
