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
COV_TOP_NAMES = $(sort $(call cov_top_names,$(filter-out $(KNOWN_FAIL_RUNS),$(TOP_RUNS)) \
	$(THROUGHPUT_RUNS) $(SCRUB_RUNS) $(CAMPAIGN_RUNS)) \
	$(addprefix stress-,$(call cov_top_names,$(STRESS_RUNS))))
COV_KNOWN_NAMES = $(call cov_top_names,$(KNOWN_FAIL_RUNS))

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
coverage-top: $$(foreach name,$$(COV_TOP_NAMES),$(COV_DATA)/top-$$(name).dat) test-known
	@for name in $(COV_KNOWN_NAMES); do \
		if [ -f $(COV_TOP_LOGS)/$$name.dat ]; then \
			cp $(COV_TOP_LOGS)/$$name.dat $(COV_DATA)/top-$$name.dat; \
		else \
			echo "top-$$name: known failing run, no coverage data"; \
		fi; \
	done

# unit benches, rebuilt with coverage, on the seeds of their own targets
COV_UNIT_FLAGS = $(MDK_SIM_FLAGS) -Wno-fatal $(COV_FLAGS) $(MDK_WAIVERS)
COV_UNITS := ing prs adp csr bcm pair act ctx cnt axw fifo ram gate
COV_UNIT_NAMES := $(addprefix unit-,$(COV_UNITS))

cov_bin = $(COV_DIR)/unit/$(1)/Vsim
cov_run = $(call cov_bin,$(1)) +verilator+rand+reset+2 $(2) \
	+verilator+coverage+file+$(COV_DATA)/unit-$(1)-$(3).dat > $(COV_DIR)/unit/$(1)/$(3).log 2>&1 || \
	{ tail -n 20 $(COV_DIR)/unit/$(1)/$(3).log; exit 1; }; \
	grep -q "$(4)" $(COV_DIR)/unit/$(1)/$(3).log || exit 1;

# The unit makefiles come later, so their source lists are read at run time.
# Every unit binary depends on all sources instead of its own list.
COV_TOP_ing = tb_ing
COV_SRC_ing = $(ING_SOURCES)
COV_TOP_prs = tb_prs
COV_SRC_prs = $(PRS_SOURCES)
COV_TOP_adp = tb_mdk_adp
COV_SRC_adp = $(MDK_ADP_RTL) dv/sva/mdk_adp_sva.sv dv/unit/adp/tb_mdk_adp.sv
COV_TOP_csr = tb_mdk_csr
COV_SRC_csr = $(MDK_CSR_RTL) dv/sva/mdk_csr_sva.sv dv/unit/csr/tb_mdk_csr.sv
COV_TOP_bcm = tb_bcm
COV_SRC_bcm = $(BCM_SOURCES)
COV_TOP_pair = tb_pair
COV_SRC_pair = $(PAIR_SOURCES)
COV_TOP_act = tb_mdk_act
COV_SRC_act = $(MDK_ACT_RTL) $(MDK_ACT_DV)
COV_TOP_ctx = tb_ctx
COV_SRC_ctx = $(CTX_SRC)
COV_TOP_cnt = tb_cnt
COV_SRC_cnt = $(CNT_SRC)
COV_TOP_axw = tb_axw
COV_SRC_axw = $(AXW_RTL) $(AXW_DV)
COV_TOP_fifo = tb_mdk_fifo
COV_SRC_fifo = $(MDK_LIB_FIFO)
COV_TOP_ram = tb_mdk_ram
COV_SRC_ram = $(MDK_LIB_RAM)
COV_TOP_gate = tb_mdk_clk_gate
COV_SRC_gate = $(MDK_LIB_GATE) dv/sva/mdk_greg_sva.sv

$(COV_DIR)/unit/%/Vsim: $(wildcard rtl/*.v rtl/lib/*.v rtl/include/*.vh dv/sva/*.sv dv/unit/*/*) \
		dv/tb/mdk_tb_random.svh
	mkdir -p $(COV_DIR)/unit/$*
	$(VERILATOR) $(COV_UNIT_FLAGS) -Irtl/include -Mdir $(COV_DIR)/unit/$* -o Vsim \
		--top-module $(COV_TOP_$*) $(COV_SRC_$*) > $(COV_DIR)/unit/$*/build.log 2>&1 || \
		{ tail -n 40 $(COV_DIR)/unit/$*/build.log; exit 1; }

.PRECIOUS: $(COV_DIR)/unit/%/Vsim

COV_UNIT_STAMPS := $(foreach unit,$(COV_UNITS),$(COV_DATA)/unit-$(unit).done)

coverage-units: $(COV_UNIT_STAMPS)

$(COV_DATA)/unit-ing.done: $(call cov_bin,ing)
	mkdir -p $(COV_DATA)
	$(foreach seed,$(ING_SEEDS),$(call cov_run,ing,+verilator+seed+$(seed) +seed=$(seed),$(seed),TEST PASSED))
	touch $@

$(COV_DATA)/unit-prs.done: $(call cov_bin,prs)
	mkdir -p $(COV_DATA)
	$(foreach seed,$(PRS_SEEDS),$(call cov_run,prs,+verilator+seed+$(seed) +seed=$(seed),$(seed),TEST PASSED))
	touch $@

$(COV_DATA)/unit-adp.done: $(call cov_bin,adp)
	mkdir -p $(COV_DATA)
	$(call cov_run,adp,+verilator+seed+$(MDK_ADP_SEED),$(MDK_ADP_SEED),TEST PASSED)
	touch $@

$(COV_DATA)/unit-csr.done: $(call cov_bin,csr)
	mkdir -p $(COV_DATA)
	$(call cov_run,csr,+verilator+seed+$(MDK_CSR_SEED),$(MDK_CSR_SEED),TEST PASSED)
	touch $@

$(COV_DATA)/unit-bcm.done: $(call cov_bin,bcm) dv/unit/bcm/gen.py
	mkdir -p $(COV_DATA)
	python3 dv/unit/bcm/gen.py --seed $(MDK_SEED) --out $(COV_DIR)/unit/bcm/script.txt
	$(call cov_run,bcm,+verilator+seed+$(MDK_SEED) +script=$(COV_DIR)/unit/bcm/script.txt,$(MDK_SEED),TEST PASSED)
	touch $@

$(COV_DATA)/unit-pair.done: $(call cov_bin,pair) dv/unit/pair/gen.py
	mkdir -p $(COV_DATA)
	python3 dv/unit/pair/gen.py --seed $(MDK_SEED) --out $(COV_DIR)/unit/pair/script.txt
	$(call cov_run,pair,+verilator+seed+$(MDK_SEED) +script=$(COV_DIR)/unit/pair/script.txt,$(MDK_SEED),TEST PASSED)
	touch $@

$(COV_DATA)/unit-act.done: $(call cov_bin,act) dv/unit/act/act_model.py
	mkdir -p $(COV_DATA)
	python3 dv/unit/act/act_model.py --seed $(MDK_ACT_SEED) --out $(COV_DIR)/unit/act/data
	$(call cov_run,act,+verilator+seed+$(MDK_ACT_SEED) +data=$(COV_DIR)/unit/act/data +rp_lat=3 +st_lat=2,fast,TEST PASSED)
	$(call cov_run,act,+verilator+seed+$(MDK_ACT_SEED) +data=$(COV_DIR)/unit/act/data +rp_lat=2 +st_lat=14,slow,TEST PASSED)
	touch $@

$(COV_DATA)/unit-ctx.done: $(call cov_bin,ctx)
	mkdir -p $(COV_DATA)
	$(foreach seed,$(CTX_SEEDS),$(call cov_run,ctx,+verilator+seed+$(seed) +seed=$(seed),$(seed),TEST PASSED))
	touch $@

$(COV_DATA)/unit-cnt.done: $(call cov_bin,cnt)
	mkdir -p $(COV_DATA)
	$(foreach seed,$(CNT_SEEDS),$(call cov_run,cnt,+verilator+seed+$(seed) +seed=$(seed),$(seed),TEST PASSED))
	touch $@

COV_AXW_RUNS = $(AXW_RUNS) $(RNG_RUNS)

$(COV_DATA)/unit-axw.done: $(call cov_bin,axw)
	mkdir -p $(COV_DATA)
	$(foreach run,$(COV_AXW_RUNS),$(call cov_run,axw,+verilator+seed+$(word 2,$(subst :, ,$(run))) +test=$(word 1,$(subst :, ,$(run))),$(subst :,-,$(run)),TEST PASSED))
	touch $@

$(COV_DATA)/unit-fifo.done: $(call cov_bin,fifo)
	mkdir -p $(COV_DATA)
	$(call cov_run,fifo,+verilator+seed+$(MDK_SEED),$(MDK_SEED),tb_mdk_fifo: PASS)
	touch $@

$(COV_DATA)/unit-ram.done: $(call cov_bin,ram)
	mkdir -p $(COV_DATA)
	$(call cov_run,ram,+verilator+seed+$(MDK_SEED),$(MDK_SEED),tb_mdk_ram: PASS)
	touch $@

$(COV_DATA)/unit-gate.done: $(call cov_bin,gate)
	mkdir -p $(COV_DATA)
	$(call cov_run,gate,+verilator+seed+$(MDK_SEED),$(MDK_SEED),tb_mdk_clk_gate: PASS)
	touch $@
