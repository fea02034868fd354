SHELL := bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

BUILD ?= build
SEED ?= 1
NPROC := $(shell nproc)
TEST_JOBS ?= $(NPROC)

TEST_TARGETS :=
TEST_MODELS :=
LINT_TARGETS :=
MODEL_TARGETS :=
MUTANT_TARGETS :=
COVERAGE_TARGETS :=
FORMAL_TARGETS :=

include tools/tools.mk
include mk/common.mk
include $(sort $(wildcard dv/*/*.mk dv/unit/*/*.mk))
include mk/lint.mk
include mk/elab.mk
include mk/synth.mk
include mk/coverage.mk

.PHONY: help ci lint test elab synth model mutants coverage formal clean

help:
	@echo "make lint       Verilator and slang on each shipped build"
	@echo "make test       every unit and top-level test, with a summary line"
	@echo "make elab       synthesis lint of the design (latches, loops, drivers)"
	@echo "make mutants    mutant runs against their tests"
	@echo "make ci         lint, test, elab, coverage, formal and mutants, as CI runs them"
	@echo "make synth      full-design synthesis, area by unit and worst slack"
	@echo "make pnr        layout of every unit, sign-off at both corners"
	@echo "make eq         netlists of every unit proved equal to their RTL"
	@echo "make netlist-sim       kb_top netlist on the C++ testbench (conv_smoke, a deformable, an attention, an ROI, a codebook and an ECC test)"
	@echo "make netlist-xstart    kb_top netlist from unknown values through reset and the first reads"
	@echo "make model      protocol models"
	@echo "make coverage   line, branch and cover-point coverage of the runs of make test"
	@echo "make formal     formal proofs of ordering, ownership and progress at small sizes"
	@echo "make clean      remove $(BUILD)/"

# Every stage runs, and the test summary is printed last. A stage's CPU time is the user and
# system time of every process that it ran.
ci:
	@status=0; \
	for goal in lint test elab coverage formal mutants; do \
	  echo "=== make $$goal"; \
	  TIMEFORMAT="=== make $$goal took %0R s, CPU %0U s user and %0S s system"; \
	  time { $(MAKE) --no-print-directory $$goal || { echo "=== make $$goal failed"; status=1; }; }; \
	done 2>&1; \
	if [[ -f $(BUILD)/logs/test-summary.txt ]]; then tail -n 1 $(BUILD)/logs/test-summary.txt; fi; \
	exit $$status

test:
	@mkdir -p $(BUILD)/logs
	@rm -f $(foreach target,$(TEST_TARGETS),$(BUILD)/logs/$(target).log) $(BUILD)/logs/test-summary.txt
	-@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) test-targets
	@python3 mk/summary.py --logs $(BUILD)/logs --known dv/known_failures.txt \
	  --out $(BUILD)/logs/test-summary.txt $(TEST_TARGETS)

# The shared models are built before any test starts. A test whose model is still building
# would otherwise be put back behind every later target.
.PHONY: test-targets
test-targets: $(TEST_MODELS) .WAIT $(TEST_TARGETS)

lint: $(LINT_TARGETS)

model:
	@[[ -n "$(strip $(MODEL_TARGETS))" ]] || { echo "model: no fragment declares MODEL_TARGETS"; false; }
	@$(MAKE) --no-print-directory $(MODEL_TARGETS)

mutants:
	@[[ -n "$(strip $(MUTANT_TARGETS))" ]] || { echo "mutants: no fragment declares MUTANT_TARGETS"; false; }
	@$(MAKE) --no-print-directory $(MUTANT_TARGETS)

coverage:
	@[[ -n "$(strip $(COVERAGE_TARGETS))" ]] || { echo "coverage: no fragment declares COVERAGE_TARGETS"; false; }
	@$(MAKE) --no-print-directory $(COVERAGE_TARGETS)

formal:
	@[[ -n "$(strip $(FORMAL_TARGETS))" ]] || { echo "formal: no fragment declares FORMAL_TARGETS"; false; }
	@$(MAKE) --no-print-directory -k -j $(NPROC) $(FORMAL_TARGETS)

clean:
	rm -rf $(BUILD)
