# line, branch and cover-point coverage over rtl/

VERILATOR_COVERAGE ?= verilator_coverage

COV_DIR := $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
COV_FLAGS := --coverage-line --coverage-user
COV_DV := $(wildcard dv/cover/*.sv)
COV_EXCLUDE := dv/cover/exclusions.txt
COV_TARGET := 90
COV_REPORT := PYTHONDONTWRITEBYTECODE=1 python3 dv/cover/cov_report.py

# The top-level bench is built once, with coverage, and every top-level run
# of the test target writes its own data file beside its log. The run lists
# are set in files read after this one, so the prerequisites are expanded a
# second time.
COV_TOP_LOGS := $(or $(TOP_DIR),$(BUILD)/top)/logs
cov_top_names = $(foreach run,$(1),$(subst :,-,$(run)))
COV_CAMPAIGN_KNOWN = $(foreach seed,$(CAMPAIGN_KNOWN_FAIL),campaign-$(seed))
COV_TOP_NAMES = $(sort $(filter-out $(COV_CAMPAIGN_KNOWN), \
	$(call cov_top_names,$(filter-out $(KNOWN_FAIL_RUNS),$(TOP_RUNS)) \
	$(THROUGHPUT_RUNS) $(SCRUB_RUNS) $(CAMPAIGN_RUNS))) \
	$(addprefix stress-,$(call cov_top_names,$(STRESS_RUNS))))
COV_KNOWN_NAMES = $(call cov_top_names,$(KNOWN_FAIL_RUNS)) $(COV_CAMPAIGN_KNOWN)

.PHONY: coverage coverage-top coverage-units

coverage: coverage-top coverage-units
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATA)/*.dat
	$(COV_REPORT) --data $(COV_DATA) --file-list $(FULL_F) --exclude $(COV_EXCLUDE) \
		--target $(COV_TARGET) --known dv/cover/known_unhit.txt \
		$(addprefix top-,$(COV_TOP_NAMES)) $(COV_UNIT_NAMES) \
		| tee $(COV_DIR)/report.txt
	grep -q "^coverage: PASS" $(COV_DIR)/report.txt

# top-level runs, one data file each
$(COV_DATA)/top-%.dat: $(COV_TOP_LOGS)/%.log
	mkdir -p $(COV_DATA)
	cp $(COV_TOP_LOGS)/$*.dat $@

# A known failing run counts when it got as far as writing its data file.
.SECONDEXPANSION:
coverage-top: $$(foreach name,$$(COV_TOP_NAMES),$(COV_DATA)/top-$$(name).dat) test-known \
		$$(foreach name,$$(COV_CAMPAIGN_KNOWN),$(COV_TOP_LOGS)/$$(name).log)
	@for name in $(COV_KNOWN_NAMES); do \
		if [ -f $(COV_TOP_LOGS)/$$name.dat ]; then \
			cp $(COV_TOP_LOGS)/$$name.dat $(COV_DATA)/top-$$name.dat; \
		else \
			echo "top-$$name: known failing run, no coverage data"; \
		fi; \
	done

# Unit benches are built with coverage by their own targets, and every run
# leaves its data file here. Mutant copies build without it.
UNIT_COV_FLAGS ?= $(COV_FLAGS)

# Every unit bench is compiled with all cover modules, and the binds to units
# that the bench does not hold bind nothing. The wrapper benches of test-lib
# get none, because their FIFO instances have no top-level counterpart.
UNIT_COV_DV = $(if $(UNIT_COV_FLAGS),$(COV_DV))
$(AXW_BIN) $(RNG_BIN): $(COV_DV)

unit_cov = $(if $(UNIT_COV_FLAGS),+verilator+coverage+file+$(COV_DATA)/unit-$(1).dat)
COV_UNIT_NAMES := $(addprefix unit-,ing-full ing-reduced prs bcm-full bcm-reduced pair-full \
	pair-reduced act adp csr csr_reduced ctx-full ctx-reduced cnt-full cnt-reduced axw rng \
	fifo ram ram_macros gate)

coverage-units: test-units
