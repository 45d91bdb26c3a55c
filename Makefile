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

# The longest chains start first: the top-level build, the two longest proofs
# and the unit benches, whose mutants follow each unit's own test.
FORMAL_SLOWEST := $(addprefix formal-,$(filter rng-evt rng-ring_cover,$(FORMAL_RUNS)))

ci: top-build $(FORMAL_SLOWEST) test-units test mutants coverage formal lint elab

test: test-top-all test-units

test-units: $(UNIT_TESTS)

TOP_SLOWEST := throughput12-1 throughput32-1 ring_full-1 throughput_mix-1 campaign-8 campaign-4 \
	campaign-7 campaign-6 campaign-5 throughput4-1 campaign-2 campaign-3 campaign-1

test-top-all: $(foreach run,$(TOP_SLOWEST),$(TOP_LOGS)/$(run).log) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
