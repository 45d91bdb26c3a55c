# synthesis and layout in the OpenROAD flow
MDK_FLOW_DIR = $(CURDIR)/$(MDK_BUILD_DIR)/flow
MDK_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(MDK_FLOW_DIR)
MDK_FLOW_FULL = $(MDK_FLOW) MDK_BUILD=full MDK_FILELIST=$(CURDIR)/$(call mdk_filelist,full)
MDK_FLOW_REDUCED = $(MDK_FLOW) MDK_BUILD=reduced \
	MDK_FILELIST=$(CURDIR)/$(call mdk_filelist,reduced)

.PHONY: synth synth-units pnr

synth: mdk-platform-check
	$(MDK_FLOW_FULL) synth
	$(MDK_FLOW_FULL) run RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl \
		RUN_LOG_NAME_STEM=synth_timing
	@awk -f syn/macro_bits.awk $(MDK_FLOW_DIR)/reports/asap7/mdk_full/base/synth_stat.txt
	@grep '^reset ' $(MDK_FLOW_DIR)/logs/asap7/mdk_full/base/synth_timing.log

# Each unit is synthesized on its own, as the top of its own run, so no constant
# crosses its ports and the sum runs a little above the flat count of synth.
MDK_UNITS := mdk_ing mdk_rbuf mdk_prs mdk_adp mdk_bcm mdk_pair mdk_act mdk_ctx mdk_cnt \
	mdk_axw mdk_rng mdk_csr
MDK_UNITS_DIR = $(CURDIR)/$(MDK_BUILD_DIR)/flow-units
MDK_UNIT_STAT = $(MDK_UNITS_DIR)/$(1)/reports/asap7/mdk_full/base/synth_stat.txt

.PHONY: $(addprefix synth-unit-,$(MDK_UNITS))

synth-units: $(addprefix synth-unit-,$(MDK_UNITS))
	@awk -v units="$(MDK_UNITS)" -f syn/unit_cells.awk doc/design.rst \
		$(foreach unit,$(MDK_UNITS),$(call MDK_UNIT_STAT,$(unit)))

$(addprefix synth-unit-,$(MDK_UNITS)): synth-unit-%: mdk-platform-check
	rm -rf $(MDK_UNITS_DIR)/$*
	mkdir -p $(MDK_UNITS_DIR)
	$(MDK_FLOW_FULL) WORK_HOME=$(MDK_UNITS_DIR)/$* DESIGN_NAME=$* synth \
		> $(MDK_UNITS_DIR)-$*.log 2>&1 || { tail -n 20 $(MDK_UNITS_DIR)-$*.log; exit 1; }
	$(MDK_FLOW_FULL) WORK_HOME=$(MDK_UNITS_DIR)/$* DESIGN_NAME=$* run \
		RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=synth_timing \
		> $(MDK_UNITS_DIR)-$*-timing.log 2>&1 || { tail -n 20 $(MDK_UNITS_DIR)-$*-timing.log; exit 1; }
	@awk '/^=== $* ===$$/ { top = 1; next } top && /^=== / { exit } \
		top && $$NF == "cells" { cells = $$1 } \
		top && $$NF ~ /^fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+$$/ { macros += $$1 } \
		END { if (cells == "") { print "$*: no cell count"; exit 1 } \
		print "$*: " cells - macros " cells outside macros" }' \
		$(call MDK_UNIT_STAT,$*)
	@awk '/slack \(/ { print "$*: worst setup slack " $$1 " ps"; found = 1; exit } \
		END { exit !found }' $(MDK_UNITS_DIR)-$*-timing.log
	@sed -n 's/^reset /$*: reset /p' $(MDK_UNITS_DIR)-$*-timing.log | grep .

# layout of the reduced build, unit by unit
# Every run is timed by /usr/bin/time, whose maximum resident size is that of
# the largest single step, the figure that decides how many runs fit at once.
MDK_PNR_DIR = $(CURDIR)/$(MDK_BUILD_DIR)/pnr
MDK_PNR_CORES ?= 2
MDK_PNR_FLOW = $(MDK_FLOW_REDUCED) WORK_HOME=$(MDK_PNR_DIR)/$(1) DESIGN_NAME=$(1) \
	NUM_CORES=$(MDK_PNR_CORES)
MDK_PNR_REPORT = $(MDK_PNR_DIR)/$(1)/reports/asap7/mdk_reduced/base/pnr_summary.rpt

.PHONY: $(addprefix pnr-,$(MDK_UNITS))

# The units that mdk_top places are its lines that open with an mdk_ name, less
# the reset synchronizer of its glue. One missing from MDK_UNITS fails the target.
MDK_TOP_UNITS = $(filter-out mdk_rst_sync,$(shell sed -n 's/^ *\(mdk_[a-z0-9_]*\)\( .*\)*$$/\1/p' rtl/mdk_top.v))

pnr: mdk-platform-check
	@test -n "$(MDK_TOP_UNITS)" || { echo "pnr: no unit found in rtl/mdk_top.v"; exit 1; }
	@test -z "$(filter-out $(MDK_UNITS),$(MDK_TOP_UNITS))" || \
		{ echo "pnr: no layout for $(filter-out $(MDK_UNITS),$(MDK_TOP_UNITS))"; exit 1; }
	@status=0; \
	for unit in $(MDK_UNITS); do \
		$(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	python3 syn/pnr_summary.py $(foreach unit,$(MDK_UNITS),$(call MDK_PNR_REPORT,$(unit))) \
		|| status=1; \
	exit $$status

$(addprefix pnr-,$(MDK_UNITS)): pnr-%: mdk-platform-check
	rm -rf $(MDK_PNR_DIR)/$*
	mkdir -p $(MDK_PNR_DIR)/$*
	/usr/bin/time -v -o $(MDK_PNR_DIR)/$*/time.txt $(call MDK_PNR_FLOW,$*) finish \
		> $(MDK_PNR_DIR)/$*.log 2>&1 || { tail -n 30 $(MDK_PNR_DIR)/$*.log; exit 1; }
	$(call MDK_PNR_FLOW,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
		RUN_LOG_NAME_STEM=pnr_report > $(MDK_PNR_DIR)/$*-report.log 2>&1 \
		|| { tail -n 30 $(MDK_PNR_DIR)/$*-report.log; exit 1; }
	python3 syn/pnr_summary.py $(call MDK_PNR_REPORT,$*)

# port paths of each unit after synthesis
# The worst input-to-output, input-to-register and register-to-output arrivals
# decide whether the half-period port budget of the constraints holds.
MDK_IO_DIR = $(CURDIR)/$(MDK_BUILD_DIR)/io-paths
MDK_IO_FLOW = $(MDK_FLOW_REDUCED) WORK_HOME=$(MDK_IO_DIR)/$(1) DESIGN_NAME=$(1)

.PHONY: io-paths $(addprefix io-paths-,$(MDK_UNITS))

io-paths: $(addprefix io-paths-,$(MDK_UNITS))

$(addprefix io-paths-,$(MDK_UNITS)): io-paths-%: mdk-platform-check
	rm -rf $(MDK_IO_DIR)/$*
	$(call MDK_IO_FLOW,$*) synth > $(MDK_IO_DIR)-$*.log 2>&1 \
		|| { tail -n 20 $(MDK_IO_DIR)-$*.log; exit 1; }
	$(call MDK_IO_FLOW,$*) run RUN_SCRIPT=$(CURDIR)/syn/io_paths.tcl \
		RUN_LOG_NAME_STEM=io_paths > $(MDK_IO_DIR)-$*-paths.log 2>&1 \
		|| { tail -n 20 $(MDK_IO_DIR)-$*-paths.log; exit 1; }
	@sed -n '/^io paths/,/^register_to_output/p' $(MDK_IO_DIR)-$*-paths.log
