# unit tests of mdk_ing, mdk_rbuf and mdk_prs
ING_TEST_DIR = $(MDK_BUILD_DIR)/ing
PRS_TEST_DIR = $(MDK_BUILD_DIR)/prs
ING_SEEDS ?= 1 7
PRS_SEEDS ?= 1 7

ING_UNIT_FLAGS = $(MDK_SIM_FLAGS) -Wno-fatal -Irtl/include $(UNIT_COV_FLAGS) $(UNIT_COV_DV)
ING_SOURCES = rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_fifo.v rtl/lib/mdk_ram_1r1w.v rtl/mdk_ing.v rtl/mdk_rbuf.v \
	dv/sva/mdk_greg_sva.sv dv/sva/mdk_fifo_sva.sv dv/sva/mdk_ing_sva.sv dv/sva/mdk_rbuf_sva.sv dv/unit/ing/tb_ing.sv
PRS_SOURCES = rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/mdk_prs_rot.v rtl/mdk_prs_cfg.v rtl/mdk_prs_ing.v rtl/mdk_prs_rp.v \
	rtl/mdk_prs.v dv/sva/mdk_greg_sva.sv dv/sva/mdk_prs_sva.sv dv/unit/prs/tb_prs.sv

UNIT_TESTS += test-ing test-prs

.PHONY: test-ing test-rbuf test-prs

# ingress and record store together, in the full and the reduced build
ing_runs = set -e; for seed in $(ING_SEEDS); do \
		$(ING_TEST_DIR)/$(1)/Vtb_ing +verilator+rand+reset+2 +verilator+seed+$$seed \
			+seed=$$seed $(call unit_cov,ing-$(1)-$$seed) > $(ING_TEST_DIR)/$(1)-$$seed.log 2>&1 || \
			{ tail -20 $(ING_TEST_DIR)/$(1)-$$seed.log; exit 1; }; \
		grep -q "TEST PASSED" $(ING_TEST_DIR)/$(1)-$$seed.log; \
		grep "accepted a beat" $(ING_TEST_DIR)/$(1)-$$seed.log; \
	done

test-ing test-rbuf: $(ING_SOURCES)
	mkdir -p $(ING_TEST_DIR) $(COV_DATA)
	$(VERILATOR) $(ING_UNIT_FLAGS) -Mdir $(ING_TEST_DIR)/full --top-module tb_ing \
		$(ING_SOURCES)
	$(call ing_runs,full)
	$(VERILATOR) $(ING_UNIT_FLAGS) +define+MDK_REDUCED -Mdir $(ING_TEST_DIR)/reduced \
		--top-module tb_ing $(ING_SOURCES)
	$(call ing_runs,reduced)
	@echo "$@: PASS"

test-prs: $(PRS_SOURCES)
	mkdir -p $(PRS_TEST_DIR) $(COV_DATA)
	$(VERILATOR) $(ING_UNIT_FLAGS) -Mdir $(PRS_TEST_DIR)/obj --top-module tb_prs $(PRS_SOURCES)
	set -e; for seed in $(PRS_SEEDS); do \
		$(PRS_TEST_DIR)/obj/Vtb_prs +verilator+rand+reset+2 +verilator+seed+$$seed \
			+seed=$$seed $(call unit_cov,prs-$$seed) > $(PRS_TEST_DIR)/prs-$$seed.log 2>&1 || \
			{ tail -20 $(PRS_TEST_DIR)/prs-$$seed.log; exit 1; }; \
		grep -q "TEST PASSED" $(PRS_TEST_DIR)/prs-$$seed.log; \
	done
	@echo "$@: PASS"
