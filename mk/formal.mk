# SymbiYosys proofs of the manager and the ring unit at the small build sizes of MDK_FORMAL
SBY ?= sby
FORMAL_DIR ?= $(or $(MDK_BUILD_DIR),$(BUILD))/formal
FORMAL_RUNS := axw-data axw-data_cover axw-flow axw-flow_cover rng-cpl rng-evt rng-mix rng-ring_cover \
	rng-shape
FORMAL_SRC := $(wildcard dv/formal/*) rtl/lib/mdk_greg.v rtl/lib/mdk_clk_gate.v rtl/lib/mdk_fifo.v \
	rtl/lib/mdk_ram_1r1w.v rtl/lib/mdk_byte_restore.v \
	rtl/lib/mdk_reg_array.v $(wildcard rtl/mdk_axw*.v) $(wildcard rtl/mdk_rng*.v) \
	$(wildcard rtl/include/*.vh)

formal_unit = $(word 1,$(subst -, ,$(1)))
formal_task = $(word 2,$(subst -, ,$(1)))

.PHONY: formal $(addprefix formal-,$(FORMAL_RUNS))


formal: $(addprefix formal-,$(FORMAL_RUNS))
	@echo "formal: PASS"

# sby exits with a non-zero code on a failed, undecided or timed-out task.
$(addprefix formal-,$(FORMAL_RUNS)): formal-%: $(FORMAL_SRC)
	mkdir -p $(FORMAL_DIR)
	TMPDIR=/tmp $(SBY) -f dv/formal/$(call formal_unit,$*).sby -d $(FORMAL_DIR)/$* \
		$(call formal_task,$*) > $(FORMAL_DIR)/$*.log 2>&1 \
		|| { grep -v "Copy " $(FORMAL_DIR)/$*.log | tail -n 20; exit 1; }
	@grep "summary: Elapsed clock" $(FORMAL_DIR)/$*.log | sed "s/^.*summary/$*/"
