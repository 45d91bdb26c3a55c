# top-level tests, model-generated folders played through the full build
TOP_DIR ?= $(BUILD)/top
TOP_OBJ := $(TOP_DIR)/obj
TOP_SIM := $(TOP_OBJ)/Vtb_top
TOP_LOGS := $(TOP_DIR)/logs
TOP_CASES := $(BUILD)/tests
TOP_GEN := PYTHONDONTWRITEBYTECODE=1 python3 dv/model/mdk_gen.py
TOP_MODEL_SRC := $(wildcard dv/model/*.py)
TOP_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(FULL_F))
TOP_DV := $(wildcard dv/sva/*.sv) $(wildcard dv/tb/*.sv) $(COV_DV)
TOP_FLAGS = --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
	--timescale 1ns/1ps -j $(TOP_JOBS) --output-groups 0 --output-split-cfuncs 5000 -Irtl/include \
	-Idv/tb --top-module tb_top $(COV_FLAGS)

# each run is a test kind and a seed, used for the generator and the simulator
TOP_RUNS := smoke:1 match:1 match:2 match:3 actions:1 actions:2 actions:3 chunks:1 chunks:2 \
	backpressure:1 backpressure:2 backpressure:3 backpressure:4 malformed:1 malformed:2 \
	malformed:3 freering:1 freering:2 rings:1 rings:2 reset:1 reset:2 reset:3 \
	prefetch_upset:1 context_upset:1 counter_upset:1 flush:1 bucket_upset:1 ring_full:1 \
	write_error:1 space_saving:1 space_saving:2 drain:1 drain:2 \
	ring_retry:1 ring_taken:1 tracker_full:1 ring_offset:1 ring_offset:2
TOP_RUNS += scrub_interval:1 scrub_prefetch_traffic:1
TOP_RUNS += read_error:1 space_upset:1 parity_malformed:1 context_meet:1 context_meet:2 \
	context_meet:3 scrub_tracker_traffic:1 ring_load:1 tracker_limit:1
TOP_RUNS += space_collide:1 space_collide:2
TOP_RUNS += sweep_meet:1 idle_meet:1 idle_meet:2 run_stop:1 run_stop:2 window_meet:1 \
	window_meet:2
TOP_RUNS += flush_meet:1 drain_meet:1
TOP_RUNS += command_rules:1
TOP_RUNS += counter_pair:1 cpl_queue_fill:1 ring_store_pair:1
TOP_RUNS += write_error_open:1 parity_open:1 write_error_contexts:1 records_limit:1
TOP_RUNS += ring_setup:1 ring_setup:2 ring_setup:3 ring_setup:4 ring_setup:5 drain_posts:1 \
	drain_posts:2 drain_posts:3
THROUGHPUT_RUNS := throughput12:1 throughput4:1 throughput32:1 throughput_mix:1

# The same folders again under heavy backpressure. Their results do not depend
# on timing, so the model's files still hold.
STRESS_RUNS := actions:1 match:2 chunks:2 malformed:1 rings:1 reset:1 space_saving:1 ring_offset:2
STRESS_KNOBS := +ready_pct=25 +gap_pct=30 +wlat_min=100 +wlat_max=768 +rlat_max=768 \
	+cons_delay=700 +watchdog=3000000

# Runs that fail on the current RTL, each a listed known issue of the README.
# They still run in every test pass and print their state, but do not fail it.
KNOWN_FAIL_RUNS :=

# ingress acceptance targets in percent
THROUGHPUT_TARGETS := throughput12-1:97 throughput4-1:95 throughput32-1:97 \
	throughput_mix-1:95

top_names = $(subst :,-,$(1))
top_kind = $(word 1,$(subst -, ,$(1)))
top_seed = $(word 2,$(subst -, ,$(1)))

TOP_TESTS += test-top test-throughput test-known

.PHONY: test-top test-throughput test-known top-build

top-build: $(TOP_SIM)

$(TOP_SIM): $(FULL_F) $(TOP_RTL) $(TOP_DV) $(wildcard dv/tb/*.svh) $(wildcard rtl/include/*.vh)
	mkdir -p $(TOP_DIR)
	$(VERILATOR) $(TOP_FLAGS) -Mdir $(TOP_OBJ) $(MDK_WAIVERS) -f $(FULL_F) $(TOP_DV) \
		> $(TOP_DIR)/build.log 2>&1 || { tail -n 40 $(TOP_DIR)/build.log; exit 1; }

# A folder is complete only once its stamp exists.
.PRECIOUS: $(TOP_DIR)/cases/%.done

$(TOP_DIR)/cases/%.done: $(TOP_MODEL_SRC)
	mkdir -p $(TOP_DIR)/cases
	rm -rf $(TOP_CASES)/$*
	$(TOP_GEN) --seed $(call top_seed,$*) --test $(call top_kind,$*) --out $(TOP_CASES)/$*
	touch $@

$(TOP_LOGS)/%.log: $(TOP_SIM) $(TOP_DIR)/cases/%.done
	mkdir -p $(TOP_LOGS)
	$(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+$(call top_seed,$*) \
		+verilator+coverage+file+$(TOP_LOGS)/$*.dat +testdir=$(TOP_CASES)/$* > $@.run 2>&1 || \
		{ tail -n 30 $@.run; exit 1; }
	grep -q "TEST PASSED" $@.run || { tail -n 30 $@.run; exit 1; }
	mv $@.run $@

$(TOP_LOGS)/stress-%.log: $(TOP_SIM) $(TOP_DIR)/cases/%.done
	mkdir -p $(TOP_LOGS)
	$(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+$(call top_seed,$*)7 $(STRESS_KNOBS) \
		+verilator+coverage+file+$(TOP_LOGS)/stress-$*.dat +testdir=$(TOP_CASES)/$* > $@.run 2>&1 || \
		{ tail -n 30 $@.run; exit 1; }
	grep -q "TEST PASSED" $@.run || { tail -n 30 $@.run; exit 1; }
	mv $@.run $@

test-top: $(foreach run,$(filter-out $(KNOWN_FAIL_RUNS),$(TOP_RUNS)) $(THROUGHPUT_RUNS), \
	$(TOP_LOGS)/$(call top_names,$(run)).log) \
	$(foreach run,$(STRESS_RUNS),$(TOP_LOGS)/stress-$(call top_names,$(run)).log)
	@echo "test-top: PASS"

test-known: $(TOP_SIM) $(foreach run,$(KNOWN_FAIL_RUNS),$(TOP_DIR)/cases/$(call top_names,$(run)).done)
	@for run in $(foreach run,$(KNOWN_FAIL_RUNS),$(call top_names,$(run))); do \
		if $(MAKE) --no-print-directory $(TOP_LOGS)/$$run.log > /dev/null 2>&1; then \
			echo "$$run: known issue, now passes"; \
		else \
			echo "$$run: known issue, still fails"; \
		fi; \
	done

# The figures are printed before the targets are checked, so they stay in the
# output of a failing run.
test-throughput: $(foreach run,$(THROUGHPUT_RUNS),$(TOP_LOGS)/$(call top_names,$(run)).log)
	@status=0; \
	for item in $(THROUGHPUT_TARGETS); do \
		name=$${item%%:*}; target=$${item##*:}; \
		grep -E "^(ingress acceptance|W utilization)" $(TOP_LOGS)/$$name.log | \
			sed "s/^/$$name: /"; \
		awk -v target=$$target '/^ingress acceptance/ { sub("%", "", $$3); found = 1; \
			exit !($$3 + 0 >= target) } END { if (!found) exit 1 }' \
			$(TOP_LOGS)/$$name.log || { echo "$$name: below $$target%"; status=1; }; \
	done; \
	exit $$status
	@echo "test-throughput: PASS"
