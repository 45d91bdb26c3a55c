# reference model self-tests and generated top-level test folders
MODEL_PY := PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=dv/model python3
MODEL_SRC := $(wildcard dv/model/*.py)
MODEL_SEED ?= 1
MODEL_PY_BUILD ?= full
MODEL_DIR := $(BUILD)/model-py
MODEL_TESTS := $(BUILD)/tests
# every kind of the top-level and scrub run lists, which later files set
MODEL_KINDS = $(sort $(foreach run,$(TOP_RUNS) $(THROUGHPUT_RUNS) $(SCRUB_RUNS), \
	$(firstword $(subst :, ,$(run)))))

UNIT_TESTS += test-model

.PHONY: test-model

# second expansion, so that the run lists are read first
test-model: $$(foreach kind,$$(MODEL_KINDS),$(MODEL_TESTS)/$$(kind)/run.txt)
	mkdir -p $(MODEL_DIR)
	$(MODEL_PY) -m unittest -v test_model > $(MODEL_DIR)/self_test.log 2>&1 || \
		{ tail -n 40 $(MODEL_DIR)/self_test.log; exit 1; }
	@echo "test-model: PASS"

# run.txt is written last, so a folder without it is incomplete
$(MODEL_TESTS)/%/run.txt: $(MODEL_SRC)
	$(MODEL_PY) dv/model/mdk_gen.py --seed $(MODEL_SEED) --build $(MODEL_PY_BUILD) --test $* \
		--out $(MODEL_TESTS)/$*
