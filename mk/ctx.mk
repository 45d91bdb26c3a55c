# commit unit test: contexts, free-chunk prefetch and counters
CTX_BUILD ?= $(MDK_BUILD_DIR)/ctx
CTX_SEEDS ?= 11 23
CTX_SRC := rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_fifo.v rtl/lib/mdk_ram_sp.v rtl/lib/mdk_ram_1r1w.v rtl/lib/mdk_ram_1r1w_mask.v \
	rtl/mdk_ctx_check.v rtl/mdk_ctx_fit.v rtl/mdk_ctx_decide.v rtl/mdk_ctx_flush.v rtl/mdk_ctx_prefetch.v rtl/mdk_ctx_pf_issue.v rtl/mdk_ctx_pf_marks.v \
	rtl/mdk_ctx_cmd.v rtl/mdk_ctx.v rtl/mdk_ctx_sched.v rtl/mdk_ctx_read.v rtl/mdk_ctx_status.v rtl/mdk_cnt.v rtl/mdk_cnt_ss.v \
	dv/sva/mdk_greg_sva.sv dv/sva/mdk_fifo_sva.sv dv/sva/mdk_ctx_sva.sv dv/sva/mdk_ctx_prefetch_sva.sv dv/sva/mdk_ctx_pf_marks_sva.sv \
	dv/sva/mdk_cnt_sva.sv dv/unit/ctx/tb_ctx.sv
CTX_SIM_FLAGS = --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
	--x-initial unique --x-assign unique \
	-j $(MDK_JOBS) -Irtl/include --top-module tb_ctx $(UNIT_COV_FLAGS) $(UNIT_COV_DV)

UNIT_TESTS += test-ctx

.PHONY: test-ctx
# The reduced build is compiled after the full build's runs have passed, so a
# failing run ends the target one compile earlier.
ctx_runs = for seed in $(CTX_SEEDS); do \
		$(CTX_BUILD)/$(1)/Vtb_ctx +verilator+rand+reset+2 +verilator+seed+$$seed \
			+seed=$$seed $(call unit_cov,ctx-$(1)-$$seed) > $(CTX_BUILD)/$(1)-$$seed.log 2>&1 || \
			{ tail -20 $(CTX_BUILD)/$(1)-$$seed.log; exit 1; }; \
		grep -q "TEST PASSED" $(CTX_BUILD)/$(1)-$$seed.log || exit 1; \
	done

test-ctx:
	mkdir -p $(CTX_BUILD) $(COV_DATA)
	$(VERILATOR) $(CTX_SIM_FLAGS) -Mdir $(CTX_BUILD)/full $(CTX_SRC) > $(CTX_BUILD)/build_full.log
	$(call ctx_runs,full)
	$(VERILATOR) $(CTX_SIM_FLAGS) +define+MDK_REDUCED -Mdir $(CTX_BUILD)/reduced $(CTX_SRC) \
		> $(CTX_BUILD)/build_reduced.log
	$(call ctx_runs,reduced)
	@echo "test-ctx: PASS"
