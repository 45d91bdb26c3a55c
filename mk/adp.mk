# adapter finder and register unit tests

UNIT_TESTS += test-adp test-csr

MDK_ADP_SEED ?= 11
MDK_CSR_SEED ?= 7
MDK_ADP_RTL = rtl/mdk_adp.v $(wildcard rtl/mdk_adp_*.v) rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v \
	dv/sva/mdk_greg_sva.sv
MDK_CSR_RTL = rtl/mdk_csr.v $(wildcard rtl/mdk_csr_*.v) rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_fifo.v dv/sva/mdk_greg_sva.sv dv/sva/mdk_fifo_sva.sv

.PHONY: test-adp test-csr

test-adp:
	mkdir -p $(MDK_BUILD_DIR)/adp $(COV_DATA)
	$(VERILATOR) $(MDK_SIM_FLAGS) -Wno-fatal -Irtl/include $(UNIT_COV_FLAGS) $(UNIT_COV_DV) -Mdir $(MDK_BUILD_DIR)/adp \
		--top-module tb_mdk_adp $(MDK_ADP_RTL) dv/sva/mdk_adp_sva.sv \
		dv/unit/adp/tb_mdk_adp.sv > $(MDK_BUILD_DIR)/adp/build.log 2>&1
	$(MDK_BUILD_DIR)/adp/Vtb_mdk_adp +verilator+rand+reset+2 \
		+verilator+seed+$(MDK_ADP_SEED) $(call unit_cov,adp) | tee $(MDK_BUILD_DIR)/adp/run.log
	grep -q "TEST PASSED" $(MDK_BUILD_DIR)/adp/run.log

test-csr:
	mkdir -p $(MDK_BUILD_DIR)/csr $(COV_DATA)
	$(VERILATOR) $(MDK_SIM_FLAGS) -Wno-fatal -Irtl/include $(UNIT_COV_FLAGS) $(UNIT_COV_DV) -Mdir $(MDK_BUILD_DIR)/csr \
		--top-module tb_mdk_csr $(MDK_CSR_RTL) dv/sva/mdk_csr_sva.sv \
		dv/unit/csr/tb_mdk_csr.sv > $(MDK_BUILD_DIR)/csr/build.log 2>&1
	$(MDK_BUILD_DIR)/csr/Vtb_mdk_csr +verilator+rand+reset+2 \
		+verilator+seed+$(MDK_CSR_SEED) $(call unit_cov,csr) | tee $(MDK_BUILD_DIR)/csr/run.log
	grep -q "TEST PASSED" $(MDK_BUILD_DIR)/csr/run.log
	mkdir -p $(MDK_BUILD_DIR)/csr_reduced
	$(VERILATOR) $(MDK_SIM_FLAGS) -Wno-fatal +define+MDK_REDUCED -Irtl/include $(UNIT_COV_FLAGS) $(UNIT_COV_DV) \
		-Mdir $(MDK_BUILD_DIR)/csr_reduced --top-module tb_mdk_csr $(MDK_CSR_RTL) \
		dv/sva/mdk_csr_sva.sv dv/unit/csr/tb_mdk_csr.sv > $(MDK_BUILD_DIR)/csr_reduced/build.log 2>&1
	$(MDK_BUILD_DIR)/csr_reduced/Vtb_mdk_csr +verilator+rand+reset+2 \
		+verilator+seed+$(MDK_CSR_SEED) $(call unit_cov,csr_reduced) | tee $(MDK_BUILD_DIR)/csr_reduced/run.log
	grep -q "TEST PASSED" $(MDK_BUILD_DIR)/csr_reduced/run.log
