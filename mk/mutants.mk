# deliberate one-line faults, each run against its unit's test on a copy of the tree
MUTANT_DIR := $(BUILD)/mutants
MUTANT_ROWS := $(shell awk -F'\t' '$$1 ~ /^M/ { print $$1 ":" $$5 }' dv/mutants/mutants.tsv)
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(word 1,$(subst :, ,$(row))))
MUTANT_SRC := Makefile $(wildcard mk/*.mk rtl/*.v rtl/lib/*.v rtl/include/*.vh dv/sva/*.sv \
	dv/tb/*.svh dv/unit/*/* dv/macros/*.v dv/mutants/*)

.PHONY: mutants

mutants: $(foreach id,$(MUTANT_IDS),$(MUTANT_DIR)/$(id).tsv)
	dv/mutants/run.sh --check

# Every mutant is one make job, started once its unit's own test has passed.
$(foreach row,$(MUTANT_ROWS),$(eval \
	$(MUTANT_DIR)/$(word 1,$(subst :, ,$(row))).tsv: | $(word 2,$(subst :, ,$(row)))))

# A row that repeats an earlier row's fault takes that row's verdict.
MUTANT_TWINS := $(shell awk -F'\t' '$$1 ~ /^M/ { key = $$3 FS $$6 FS $$7; \
	if (key in first) print $$1 ":" first[key]; else first[key] = $$1 }' dv/mutants/mutants.tsv)
$(foreach pair,$(MUTANT_TWINS),$(eval \
	$(MUTANT_DIR)/$(word 1,$(subst :, ,$(pair))).tsv: $(MUTANT_DIR)/$(word 2,$(subst :, ,$(pair))).tsv))

$(MUTANT_DIR)/%.tsv: $(MUTANT_SRC)
	mkdir -p $(MUTANT_DIR)
	dv/mutants/run.sh --one $* > $@.run
	mv $@.run $@
