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

# Unit benches, rebuilt with coverage, run as their own targets run them: each
# bench in every build that its target builds, on the same seeds and runs.
COV_UNIT_FLAGS = $(MDK_SIM_FLAGS) -Wno-fatal $(COV_FLAGS) $(MDK_WAIVERS)
COV_UNITS := ing ing_reduced prs adp csr csr_reduced bcm bcm_reduced pair pair_reduced act \
	ctx ctx_reduced cnt cnt_reduced axw rng fifo ram ram_macros gate
COV_UNIT_NAMES := $(addprefix unit-,$(COV_UNITS))

cov_bin = $(COV_DIR)/unit/$(1)/Vsim
cov_run = $(call cov_bin,$(1)) +verilator+rand+reset+2 $(2) \
	+verilator+coverage+file+$(COV_DATA)/unit-$(1)-$(3).dat > $(COV_DIR)/unit/$(1)/$(3).log 2>&1 || \
	{ tail -n 20 $(COV_DIR)/unit/$(1)/$(3).log; exit 1; }; \
	grep -q "$(4)" $(COV_DIR)/unit/$(1)/$(3).log || exit 1;

# The unit makefiles come later, so their source lists are read at run time.
# Every unit binary depends on all sources instead of its own list.
COV_REDUCED := +define+MDK_REDUCED
COV_TOP_ing = tb_ing
COV_SRC_ing = $(ING_SOURCES)
COV_TOP_ing_reduced = tb_ing
COV_SRC_ing_reduced = $(ING_SOURCES)
COV_DEF_ing_reduced = $(COV_REDUCED)
COV_TOP_prs = tb_prs
COV_SRC_prs = $(PRS_SOURCES)
COV_TOP_adp = tb_mdk_adp
COV_SRC_adp = $(MDK_ADP_RTL) dv/sva/mdk_adp_sva.sv dv/unit/adp/tb_mdk_adp.sv
COV_TOP_csr = tb_mdk_csr
COV_SRC_csr = $(MDK_CSR_RTL) dv/sva/mdk_csr_sva.sv dv/unit/csr/tb_mdk_csr.sv
COV_TOP_csr_reduced = tb_mdk_csr
COV_SRC_csr_reduced = $(COV_SRC_csr)
COV_DEF_csr_reduced = $(COV_REDUCED)
COV_TOP_bcm = tb_bcm
COV_SRC_bcm = $(BCM_SOURCES)
COV_TOP_bcm_reduced = tb_bcm
COV_SRC_bcm_reduced = $(BCM_SOURCES)
COV_DEF_bcm_reduced = $(COV_REDUCED)
COV_TOP_pair = tb_pair
COV_SRC_pair = $(PAIR_SOURCES)
COV_TOP_pair_reduced = tb_pair
COV_SRC_pair_reduced = $(PAIR_SOURCES)
COV_DEF_pair_reduced = $(COV_REDUCED)
COV_TOP_act = tb_mdk_act
COV_SRC_act = $(MDK_ACT_RTL) $(MDK_ACT_DV)
COV_TOP_ctx = tb_ctx
COV_SRC_ctx = $(CTX_SRC)
COV_TOP_ctx_reduced = tb_ctx
COV_SRC_ctx_reduced = $(CTX_SRC)
COV_DEF_ctx_reduced = $(COV_REDUCED)
COV_TOP_cnt = tb_cnt
COV_SRC_cnt = $(CNT_SRC)
COV_TOP_cnt_reduced = tb_cnt
COV_SRC_cnt_reduced = $(CNT_SRC)
COV_DEF_cnt_reduced = $(COV_REDUCED)
COV_TOP_axw = tb_axw
COV_SRC_axw = $(AXW_RTL) $(AXW_DV)
COV_TOP_rng = tb_rng
COV_SRC_rng = $(RNG_RTL) $(RNG_DV)
COV_TOP_fifo = tb_mdk_fifo
COV_SRC_fifo = $(MDK_LIB_FIFO)
COV_TOP_ram = tb_mdk_ram
COV_SRC_ram = $(MDK_LIB_RAM)
COV_TOP_ram_macros = tb_mdk_ram
COV_SRC_ram_macros = $(MDK_LIB_RAM) $(wildcard dv/macros/*.v)
COV_DEF_ram_macros = +define+MDK_SYNTH_MACROS
COV_TOP_gate = tb_mdk_clk_gate
COV_SRC_gate = $(MDK_LIB_GATE) dv/sva/mdk_greg_sva.sv

$(COV_DIR)/unit/%/Vsim: $(wildcard rtl/*.v rtl/lib/*.v rtl/include/*.vh dv/sva/*.sv dv/unit/*/*) \
		dv/tb/mdk_tb_random.svh
	mkdir -p $(COV_DIR)/unit/$*
	$(VERILATOR) $(COV_UNIT_FLAGS) $(COV_DEF_$*) -Irtl/include -Mdir $(COV_DIR)/unit/$* -o Vsim \
		--top-module $(COV_TOP_$*) $(COV_SRC_$*) > $(COV_DIR)/unit/$*/build.log 2>&1 || \
		{ tail -n 40 $(COV_DIR)/unit/$*/build.log; exit 1; }

.PRECIOUS: $(COV_DIR)/unit/%/Vsim

COV_UNIT_STAMPS := $(foreach unit,$(COV_UNITS),$(COV_DATA)/unit-$(unit).done)

coverage-units: $(COV_UNIT_STAMPS)

cov_stamps = $(foreach unit,$(1),$(COV_DATA)/unit-$(unit).done)

# benches that take their seed twice, once as a plusarg of their own
COV_SEEDS_ing = $(ING_SEEDS)
COV_SEEDS_ing_reduced = $(ING_SEEDS)
COV_SEEDS_prs = $(PRS_SEEDS)
COV_SEEDS_ctx = $(CTX_SEEDS)
COV_SEEDS_ctx_reduced = $(CTX_SEEDS)
COV_SEEDS_cnt = $(CNT_SEEDS)
COV_SEEDS_cnt_reduced = $(CNT_SEEDS)
COV_SEEDED := ing ing_reduced prs ctx ctx_reduced cnt cnt_reduced

$(call cov_stamps,$(COV_SEEDED)): $(COV_DATA)/unit-%.done: $(COV_DIR)/unit/%/Vsim
	mkdir -p $(COV_DATA)
	$(foreach seed,$(COV_SEEDS_$*),$(call cov_run,$*,+verilator+seed+$(seed) +seed=$(seed),$(seed),TEST PASSED))
	touch $@

# benches on one seed, each with its own pass line
COV_SEED_adp = $(MDK_ADP_SEED)
COV_SEED_csr = $(MDK_CSR_SEED)
COV_SEED_csr_reduced = $(MDK_CSR_SEED)
COV_SEED_fifo = $(MDK_SEED)
COV_SEED_ram = $(MDK_SEED)
COV_SEED_ram_macros = $(MDK_SEED)
COV_SEED_gate = $(MDK_SEED)
COV_PASS_adp = TEST PASSED
COV_PASS_csr = TEST PASSED
COV_PASS_csr_reduced = TEST PASSED
COV_PASS_fifo = tb_mdk_fifo: PASS
COV_PASS_ram = tb_mdk_ram: PASS
COV_PASS_ram_macros = tb_mdk_ram: PASS
COV_PASS_gate = tb_mdk_clk_gate: PASS
COV_SINGLE := adp csr csr_reduced fifo ram ram_macros gate

$(call cov_stamps,$(COV_SINGLE)): $(COV_DATA)/unit-%.done: $(COV_DIR)/unit/%/Vsim
	mkdir -p $(COV_DATA)
	$(call cov_run,$*,+verilator+seed+$(COV_SEED_$*),$(COV_SEED_$*),$(COV_PASS_$*))
	touch $@

# match benches, each build with its own script from the model
COV_SCRIPTED := bcm bcm_reduced pair pair_reduced

$(call cov_stamps,$(COV_SCRIPTED)): $(COV_DATA)/unit-%.done: $(COV_DIR)/unit/%/Vsim \
		dv/unit/bcm/gen.py dv/unit/pair/gen.py
	mkdir -p $(COV_DATA)
	python3 dv/unit/$(firstword $(subst _, ,$*))/gen.py --seed $(MDK_SEED) \
		--out $(COV_DIR)/unit/$*/script.txt $(if $(COV_DEF_$*),--reduced)
	$(call cov_run,$*,+verilator+seed+$(MDK_SEED) +script=$(COV_DIR)/unit/$*/script.txt,$(MDK_SEED),TEST PASSED)
	touch $@

$(COV_DATA)/unit-act.done: $(call cov_bin,act) dv/unit/act/act_model.py
	mkdir -p $(COV_DATA)
	python3 dv/unit/act/act_model.py --seed $(MDK_ACT_SEED) --out $(COV_DIR)/unit/act/data
	$(call cov_run,act,+verilator+seed+$(MDK_ACT_SEED) +data=$(COV_DIR)/unit/act/data +rp_lat=3 +st_lat=2,fast,TEST PASSED)
	$(call cov_run,act,+verilator+seed+$(MDK_ACT_SEED) +data=$(COV_DIR)/unit/act/data +rp_lat=2 +st_lat=14,slow,TEST PASSED)
	touch $@

# manager and ring unit bench, and the ring unit alone
COV_RUNS_axw = $(AXW_RUNS) $(RNG_RUNS)
COV_RUNS_rng = $(RNG_ALONE_RUNS)

$(call cov_stamps,axw rng): $(COV_DATA)/unit-%.done: $(COV_DIR)/unit/%/Vsim
	mkdir -p $(COV_DATA)
	$(foreach run,$(COV_RUNS_$*),$(call cov_run,$*,+verilator+seed+$(word 2,$(subst :, ,$(run))) +test=$(word 1,$(subst :, ,$(run))),$(subst :,-,$(run)),TEST PASSED))
	touch $@
