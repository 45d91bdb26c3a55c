# unit tests of mdk_bcm and mdk_pair
BCM_TEST_DIR = $(MDK_BUILD_DIR)/bcm
PAIR_TEST_DIR = $(MDK_BUILD_DIR)/pair

MATCH_UNIT_FLAGS = $(MDK_SIM_FLAGS) -Wno-fatal -Irtl/include $(UNIT_COV_FLAGS) $(UNIT_COV_DV)
BCM_SOURCES = rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_ram_sp.v rtl/mdk_bcm_table.v \
	rtl/mdk_bcm.v dv/sva/mdk_greg_sva.sv dv/sva/mdk_bcm_sva.sv dv/unit/bcm/tb_bcm.sv
PAIR_SOURCES = rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_ram_sp.v rtl/mdk_pair.v \
	dv/sva/mdk_greg_sva.sv dv/sva/mdk_pair_sva.sv dv/unit/pair/tb_pair.sv

UNIT_TESTS += test-bcm test-pair

.PHONY: test-bcm test-pair

# The script of each build comes from the Python model with the same seed. The
# reduced build is compiled after the full build has passed.
match_run = set -e; \
	python3 dv/unit/$(1)/gen.py --seed $(MDK_SEED) --out $(2)/$(3).txt \
		$(if $(filter reduced,$(3)),--reduced); \
	$(2)/$(3)/Vtb_$(1) $(MDK_RUN_FLAGS) +script=$(2)/$(3).txt $(call unit_cov,$(1)-$(3)) \
		> $(2)/$(3).log 2>&1 || { tail -20 $(2)/$(3).log; exit 1; }; \
	grep -q "TEST PASSED" $(2)/$(3).log; \
	grep "^tb_$(1)" $(2)/$(3).log

test-bcm: $(BCM_SOURCES) dv/unit/bcm/gen.py
	mkdir -p $(BCM_TEST_DIR) $(COV_DATA)
	$(VERILATOR) $(MATCH_UNIT_FLAGS) -Mdir $(BCM_TEST_DIR)/full --top-module tb_bcm \
		$(BCM_SOURCES)
	$(call match_run,bcm,$(BCM_TEST_DIR),full)
	$(VERILATOR) $(MATCH_UNIT_FLAGS) +define+MDK_REDUCED -Mdir $(BCM_TEST_DIR)/reduced \
		--top-module tb_bcm $(BCM_SOURCES)
	$(call match_run,bcm,$(BCM_TEST_DIR),reduced)

test-pair: $(PAIR_SOURCES) dv/unit/pair/gen.py
	mkdir -p $(PAIR_TEST_DIR) $(COV_DATA)
	$(VERILATOR) $(MATCH_UNIT_FLAGS) -Mdir $(PAIR_TEST_DIR)/full --top-module tb_pair \
		$(PAIR_SOURCES)
	$(call match_run,pair,$(PAIR_TEST_DIR),full)
	$(VERILATOR) $(MATCH_UNIT_FLAGS) +define+MDK_REDUCED -Mdir $(PAIR_TEST_DIR)/reduced \
		--top-module tb_pair $(PAIR_SOURCES)
	$(call match_run,pair,$(PAIR_TEST_DIR),reduced)
