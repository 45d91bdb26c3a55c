# manager and ring unit tests, one bench with both units
AXW_DIR ?= $(or $(MDK_BUILD_DIR),$(BUILD))/axw
RNG_DIR ?= $(or $(MDK_BUILD_DIR),$(BUILD))/rng
AXW_BIN := $(AXW_DIR)/obj/Vtb_axw
AXW_RTL := rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_fifo.v rtl/lib/mdk_ram_1r1w.v \
	rtl/lib/mdk_byte_restore.v rtl/lib/mdk_reg_array.v rtl/mdk_axw_iss.v rtl/mdk_axw_wr.v rtl/mdk_axw_flags.v \
	rtl/mdk_axw_trk.v rtl/mdk_axw_rd.v rtl/mdk_axw.v rtl/mdk_rng_queue.v rtl/mdk_rng.v
AXW_DV := dv/sva/mdk_greg_sva.sv dv/sva/mdk_fifo_sva.sv dv/sva/mdk_axw_sva.sv dv/sva/mdk_rng_sva.sv \
	dv/sva/mdk_rng_ring_sva.sv \
	dv/unit/axw/tb_axw.sv
AXW_FLAGS = --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
	-j $(MDK_JOBS) -Irtl/include -Idv/tb --top-module tb_axw $(UNIT_COV_FLAGS) $(UNIT_COV_DV)

# each run is a test name and its seed
AXW_RUNS := random:3 random:17 throughput:5 small:7 errors:11 errors:23 error_parity:109 \
	tracker:13 tracker:43 reset:19 overflow:29 overflow:53 scrub:47 scrub:59 storm:72 wq_upset:83 flag_upset:89 ring_q_upset:97 \
	tracker_parity:101 tracker_kind:101 wq_double:83 wq_triple:83 ring_q_double:97 ring_q_triple:97
AXW_RUNS += resume_meet:5
RNG_RUNS := rings:31 rings:37 errors:41 ring_taken:61 ring_retry:67 events:73 events:79

# the ring unit alone, with entries upset in its store
RNG_BIN := $(RNG_DIR)/obj/Vtb_rng
RNG_RTL := rtl/lib/mdk_clk_gate.v rtl/lib/mdk_greg.v rtl/lib/mdk_fifo.v rtl/lib/mdk_ram_1r1w.v \
	rtl/lib/mdk_byte_restore.v rtl/mdk_rng_queue.v rtl/mdk_rng.v
RNG_DV := dv/sva/mdk_greg_sva.sv dv/sva/mdk_rng_sva.sv dv/sva/mdk_rng_ring_sva.sv \
	dv/unit/axw/tb_rng.sv
RNG_ALONE_RUNS := upsets:83 upsets:89 upsets_dense:97 upsets_double:103 upsets_double:107 \
	clean:101
RNG_ALONE_RUNS += irq_meet:1

axw_run = $(AXW_BIN) +verilator+rand+reset+2 +verilator+seed+$(word 2,$(subst :, ,$(1))) \
	+test=$(word 1,$(subst :, ,$(1))) $(call unit_cov,$(3)-$(subst :,-,$(1))) \
	> $(2)/$(subst :,-,$(1)).log 2>&1 || \
	{ tail -n 20 $(2)/$(subst :,-,$(1)).log; exit 1; }; \
	grep -q "TEST PASSED" $(2)/$(subst :,-,$(1)).log || exit 1;

rng_run = $(RNG_BIN) +verilator+rand+reset+2 +verilator+seed+$(word 2,$(subst :, ,$(1))) \
	+test=$(word 1,$(subst :, ,$(1))) $(call unit_cov,$(3)-$(subst :,-,$(1))) \
	> $(2)/$(subst :,-,$(1)).log 2>&1 || \
	{ tail -n 20 $(2)/$(subst :,-,$(1)).log; exit 1; }; \
	grep -q "TEST PASSED" $(2)/$(subst :,-,$(1)).log || exit 1;

UNIT_TESTS += test-axw test-rng

.PHONY: test-axw test-rng

$(AXW_BIN): $(AXW_RTL) $(AXW_DV) $(wildcard rtl/include/*.vh)
	mkdir -p $(AXW_DIR)
	$(VERILATOR) $(AXW_FLAGS) -Mdir $(AXW_DIR)/obj $(AXW_RTL) $(AXW_DV) \
		> $(AXW_DIR)/build.log 2>&1 || { tail -n 40 $(AXW_DIR)/build.log; exit 1; }

test-axw: $(AXW_BIN)
	mkdir -p $(COV_DATA)
	$(foreach run,$(AXW_RUNS),$(call axw_run,$(run),$(AXW_DIR),axw))
	@echo "test-axw: PASS"

$(RNG_BIN): $(RNG_RTL) $(RNG_DV) $(wildcard rtl/include/*.vh)
	mkdir -p $(RNG_DIR)
	$(VERILATOR) $(subst tb_axw,tb_rng,$(AXW_FLAGS)) -Mdir $(RNG_DIR)/obj $(RNG_RTL) $(RNG_DV) \
		> $(RNG_DIR)/build.log 2>&1 || { tail -n 40 $(RNG_DIR)/build.log; exit 1; }

test-rng: $(AXW_BIN) $(RNG_BIN)
	mkdir -p $(RNG_DIR) $(COV_DATA)
	$(foreach run,$(RNG_RUNS),$(call axw_run,$(run),$(RNG_DIR),axw))
	$(foreach run,$(RNG_ALONE_RUNS),$(call rng_run,$(run),$(RNG_DIR),rng))
	@echo "test-rng: PASS"
