# counter unit test: space-saving table and counter scrub
CNT_BUILD ?= $(MDK_BUILD_DIR)/cnt
CNT_SEEDS ?= 5 17
CNT_SRC := rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_ram_sp.v rtl/lib/mdk_ram_1r1w.v rtl/mdk_cnt_ss.v rtl/mdk_cnt.v dv/sva/mdk_cnt_sva.sv \
	dv/sva/mdk_cnt_ss_sva.sv dv/sva/mdk_greg_sva.sv dv/unit/cnt/tb_cnt.sv
CNT_SIM_FLAGS = --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
	--x-initial unique --x-assign unique \
	-j $(MDK_JOBS) -Irtl/include --top-module tb_cnt $(UNIT_COV_FLAGS) $(UNIT_COV_DV)

# directed runs of the full build, each a test name and a seed
CNT_RUNS := window_busy:5
CNT_RUNS += drain_meet:5
CNT_RUNS += quar_seq:5
CNT_RUNS += scrub_write_meet:5
CNT_RUNS += scrub_find_meet:5
CNT_RUNS += drain_scrub_meet:5
CNT_RUNS += clear_search_meet:5

UNIT_TESTS += test-cnt

.PHONY: test-cnt
test-cnt:
	mkdir -p $(CNT_BUILD) $(COV_DATA)
	$(VERILATOR) $(CNT_SIM_FLAGS) -Mdir $(CNT_BUILD)/full $(CNT_SRC) > $(CNT_BUILD)/build_full.log
	$(VERILATOR) $(CNT_SIM_FLAGS) +define+MDK_REDUCED -Mdir $(CNT_BUILD)/reduced $(CNT_SRC) \
		> $(CNT_BUILD)/build_reduced.log
	for seed in $(CNT_SEEDS); do \
		for size in full reduced; do \
			$(CNT_BUILD)/$$size/Vtb_cnt +verilator+rand+reset+2 +verilator+seed+$$seed \
				+seed=$$seed $(call unit_cov,cnt-$$size-$$seed) > $(CNT_BUILD)/$$size-$$seed.log 2>&1 || \
				{ tail -20 $(CNT_BUILD)/$$size-$$seed.log; exit 1; }; \
			grep -q "TEST PASSED" $(CNT_BUILD)/$$size-$$seed.log || exit 1; \
			grep "^tb_cnt" $(CNT_BUILD)/$$size-$$seed.log; \
		done; \
	done
	for run in $(CNT_RUNS); do \
		name=$${run%%:*}; seed=$${run##*:}; \
		$(CNT_BUILD)/full/Vtb_cnt +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			+test=$$name $(call unit_cov,cnt-full-$$name-$$seed) > $(CNT_BUILD)/full-$$name-$$seed.log 2>&1 || \
			{ tail -20 $(CNT_BUILD)/full-$$name-$$seed.log; exit 1; }; \
		grep -q "TEST PASSED" $(CNT_BUILD)/full-$$name-$$seed.log || exit 1; \
		grep "^tb_cnt" $(CNT_BUILD)/full-$$name-$$seed.log; \
	done
	@echo "test-cnt: PASS"
