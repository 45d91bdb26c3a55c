# rewrite unit test

UNIT_TESTS += test-act

MDK_ACT_SEED ?= 1
MDK_ACT_DIR = $(MDK_BUILD_DIR)/act
MDK_ACT_RTL = rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_ram_1r1w.v \
	$(wildcard rtl/mdk_act_*.v) rtl/mdk_act.v
MDK_ACT_DV = dv/sva/mdk_greg_sva.sv dv/sva/mdk_act_sva.sv dv/unit/act/tb_mdk_act.sv
MDK_ACT_SIM = $(MDK_ACT_DIR)/Vtb_mdk_act +verilator+rand+reset+2 \
	+verilator+seed+$(MDK_ACT_SEED) +data=$(MDK_ACT_DIR)/data

# The second run returns the parser statistics twelve cycles late, after
# several later records have started.
.PHONY: test-act

test-act:
	mkdir -p $(MDK_ACT_DIR) $(COV_DATA)
	python3 dv/unit/act/act_model.py --seed $(MDK_ACT_SEED) --out $(MDK_ACT_DIR)/data
	$(VERILATOR) $(MDK_SIM_FLAGS) -Wno-fatal -Irtl/include $(UNIT_COV_FLAGS) $(UNIT_COV_DV) -Mdir $(MDK_ACT_DIR) \
		--top-module tb_mdk_act $(MDK_ACT_RTL) $(MDK_ACT_DV) > $(MDK_ACT_DIR)/build.log 2>&1
	$(MDK_ACT_SIM) +rp_lat=3 +st_lat=2 $(call unit_cov,act-fast) | tee $(MDK_ACT_DIR)/fast.log
	grep -q "TEST PASSED" $(MDK_ACT_DIR)/fast.log
	$(MDK_ACT_SIM) +rp_lat=2 +st_lat=14 $(call unit_cov,act-slow) | tee $(MDK_ACT_DIR)/slow.log
	grep -q "TEST PASSED" $(MDK_ACT_DIR)/slow.log
