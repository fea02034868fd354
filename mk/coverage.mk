# The counts come from the runs of make test, so make coverage runs no test itself. It merges
# the coverage files of CI's Verilator tests and checks the design's line and branch coverage
# and the test plan's cover points.
COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_RUNS = $(filter $(COVERAGE_TESTS),$(TEST_TARGETS))
COVER_POINT_TESTS := test-top test-sampler
COVERAGE_ANNOTATE ?= 1

COVERAGE_TARGETS += coverage-report

.PHONY: coverage-report

coverage-report:
	@[[ "$(COVERAGE)" == 1 ]] || { echo "coverage: the tests were built with COVERAGE=$(COVERAGE)"; false; }
	@mkdir -p $(COVERAGE_DIR) $(BUILD)/logs
	@python3 dv/coverage/report.py --build $(BUILD) --tests $(COVERAGE_RUNS) \
	  --cover-tests $(COVER_POINT_TESTS) --design rtl/kb_top.f --units dv/coverage/units.txt \
	  --plan dv/coverage/cover_plan.txt --gaps dv/coverage/cover_gaps.txt \
	  --issues doc/known_issues.rst --out $(COVERAGE_DIR) \
	  $(if $(filter 1,$(COVERAGE_ANNOTATE)),--annotate) 2>&1 | tee $(BUILD)/logs/coverage.log
