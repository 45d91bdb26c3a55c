SHELL := /bin/bash
export TMPDIR ?= /tmp

FULL_F := rtl/full.f
REDUCED_F := rtl/reduced.f
BUILD := build

UNIT_TESTS := test-lib
TOP_TESTS :=

include $(wildcard mk/*.mk)

.PHONY: all ci lint test elab test-units test-top-all mutants model synth pnr clean

all: ci

# The longest chains start first: the mutants, then the top-level build and
# its slowest runs.
ci: mutants test coverage formal lint elab

test: test-top-all test-units

test-units: $(UNIT_TESTS)

TOP_SLOWEST := throughput12-1 throughput32-1 ring_full-1 throughput_mix-1 campaign-8 campaign-4 \
	campaign-7 campaign-6 campaign-5 throughput4-1 campaign-2 campaign-3 campaign-1

test-top-all: $(foreach run,$(TOP_SLOWEST),$(TOP_LOGS)/$(run).log) $(TOP_TESTS)

# Mutant builds find the unit builds in the compiler cache.
mutants: test-units

clean:
	rm -rf $(BUILD)
