BUILD ?= build
TESTS ?= $(notdir $(patsubst %/,%,$(dir $(wildcard dv/tb/*/runs.txt))))

include tools/flow.mk
.DEFAULT_GOAL := all

.PHONY: all test lint elab clean

all: lint test elab

test:
	tools/run_tests.sh $(BUILD)/test $(TESTS)

test-%:
	tools/run_tests.sh $(BUILD)/test-$* $*

clean:
	rm -rf $(BUILD)

# Time-difference resolution target, outside CI: tables built by the engine
# at 2^25 codes per channel, about 2^27 cycles in an optimized Verilator build.
.PHONY: resolution
resolution:
	dv/scripts/resolution.sh $(BUILD)/resolution

# Line, branch and cover-point coverage of the RTL over the regression's
# Verilator runs, merged across testbenches.
COVERAGE_DIR := $(BUILD)/test/coverage
.PHONY: coverage
coverage: test
	@rm -f $(BUILD)/test/merged.dat $(BUILD)/test/merged.info
	@ls $(COVERAGE_DIR)/*.dat >/dev/null 2>&1 || { echo "FAIL coverage (no coverage data in $(COVERAGE_DIR))"; exit 1; }
	@verilator_coverage --write $(BUILD)/test/merged.dat $(COVERAGE_DIR)/*.dat
	@verilator_coverage --write-info $(BUILD)/test/merged.info $(BUILD)/test/merged.dat
	@/usr/bin/python3 dv/scripts/coverage_report.py $(BUILD)/test/merged.info $(BUILD)/test/merged.dat \
		dv/coverage/exclusions.tsv dv/coverage/cover_points.tsv >$(BUILD)/test/coverage.txt; \
		status=$$?; cat $(BUILD)/test/coverage.txt; exit $$status
