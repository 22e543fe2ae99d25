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
