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
