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

ci: lint test elab coverage formal mutants

test: test-units test-top-all

test-units: $(UNIT_TESTS)

test-top-all: $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
