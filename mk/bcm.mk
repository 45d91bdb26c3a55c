# unit tests of mdk_bcm and mdk_pair
BCM_TEST_DIR = $(MDK_BUILD_DIR)/bcm
PAIR_TEST_DIR = $(MDK_BUILD_DIR)/pair

MATCH_UNIT_FLAGS = $(MDK_SIM_FLAGS) -Wno-fatal -Irtl/include
BCM_SOURCES = rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_ram_sp.v rtl/mdk_bcm_table.v \
	rtl/mdk_bcm.v dv/sva/mdk_greg_sva.sv dv/sva/mdk_bcm_sva.sv dv/unit/bcm/tb_bcm.sv
PAIR_SOURCES = rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_ram_sp.v rtl/mdk_pair.v \
	dv/sva/mdk_greg_sva.sv dv/sva/mdk_pair_sva.sv dv/unit/pair/tb_pair.sv

UNIT_TESTS += test-bcm test-pair

.PHONY: test-bcm test-pair

# The script of each build comes from the Python model with the same seed.
test-bcm: $(BCM_SOURCES) dv/unit/bcm/gen.py
	mkdir -p $(BCM_TEST_DIR)
	$(VERILATOR) $(MATCH_UNIT_FLAGS) -Mdir $(BCM_TEST_DIR)/full --top-module tb_bcm \
		$(BCM_SOURCES)
	$(VERILATOR) $(MATCH_UNIT_FLAGS) +define+MDK_REDUCED -Mdir $(BCM_TEST_DIR)/reduced \
		--top-module tb_bcm $(BCM_SOURCES)
	set -e; for build in full reduced; do \
		python3 dv/unit/bcm/gen.py --seed $(MDK_SEED) --out $(BCM_TEST_DIR)/$$build.txt \
			$$( [ $$build = reduced ] && echo --reduced ); \
		$(BCM_TEST_DIR)/$$build/Vtb_bcm $(MDK_RUN_FLAGS) +script=$(BCM_TEST_DIR)/$$build.txt \
			> $(BCM_TEST_DIR)/$$build.log 2>&1 || { tail -20 $(BCM_TEST_DIR)/$$build.log; exit 1; }; \
		grep -q "TEST PASSED" $(BCM_TEST_DIR)/$$build.log; \
		grep "^tb_bcm" $(BCM_TEST_DIR)/$$build.log; \
	done

test-pair: $(PAIR_SOURCES) dv/unit/pair/gen.py
	mkdir -p $(PAIR_TEST_DIR)
	$(VERILATOR) $(MATCH_UNIT_FLAGS) -Mdir $(PAIR_TEST_DIR)/full --top-module tb_pair \
		$(PAIR_SOURCES)
	$(VERILATOR) $(MATCH_UNIT_FLAGS) +define+MDK_REDUCED -Mdir $(PAIR_TEST_DIR)/reduced \
		--top-module tb_pair $(PAIR_SOURCES)
	set -e; for build in full reduced; do \
		python3 dv/unit/pair/gen.py --seed $(MDK_SEED) --out $(PAIR_TEST_DIR)/$$build.txt \
			$$( [ $$build = reduced ] && echo --reduced ); \
		$(PAIR_TEST_DIR)/$$build/Vtb_pair $(MDK_RUN_FLAGS) +script=$(PAIR_TEST_DIR)/$$build.txt \
			> $(PAIR_TEST_DIR)/$$build.log 2>&1 || { tail -20 $(PAIR_TEST_DIR)/$$build.log; exit 1; }; \
		grep -q "TEST PASSED" $(PAIR_TEST_DIR)/$$build.log; \
		grep "^tb_pair" $(PAIR_TEST_DIR)/$$build.log; \
	done
