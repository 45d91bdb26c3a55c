# SymbiYosys proofs of the manager at the small build sizes of MDK_FORMAL
SBY ?= sby
FORMAL_DIR ?= $(or $(MDK_BUILD_DIR),$(BUILD))/formal
FORMAL_AXW_TASKS := data data_cover flow flow_cover
FORMAL_AXW_SRC := dv/formal/axw.sby dv/formal/mdk_axw_formal.sv rtl/lib/mdk_greg.v \
	rtl/lib/mdk_clk_gate.v rtl/lib/mdk_fifo.v rtl/lib/mdk_ram_1r1w.v $(wildcard rtl/mdk_axw*.v) \
	$(wildcard rtl/include/*.vh)

.PHONY: formal $(addprefix formal-axw-,$(FORMAL_AXW_TASKS))

ci: formal

formal: $(addprefix formal-axw-,$(FORMAL_AXW_TASKS))
	@echo "formal: PASS"

# sby exits with a non-zero code on a failed, undecided or timed-out task.
$(addprefix formal-axw-,$(FORMAL_AXW_TASKS)): formal-axw-%: $(FORMAL_AXW_SRC)
	mkdir -p $(FORMAL_DIR)
	TMPDIR=/tmp $(SBY) -f dv/formal/axw.sby -d $(FORMAL_DIR)/axw_$* $* > $(FORMAL_DIR)/axw_$*.log 2>&1 \
		|| { grep -v "Copy " $(FORMAL_DIR)/axw_$*.log | tail -n 20; exit 1; }
	@grep "summary: Elapsed clock" $(FORMAL_DIR)/axw_$*.log | sed "s/^.*summary/axw $*/"
