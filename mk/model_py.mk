# reference model self-tests and generated top-level test folders
MODEL_PY := PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=dv/model python3
MODEL_SRC := $(wildcard dv/model/*.py)
MODEL_SEED ?= 1
MODEL_PY_BUILD ?= full
MODEL_DIR := $(BUILD)/model-py
MODEL_TESTS := $(BUILD)/tests
MODEL_KINDS := smoke match actions chunks backpressure malformed freering rings reset \
	throughput12 throughput4 throughput32 throughput_mix prefetch_upset context_upset \
	counter_upset flush bucket_upset ring_full write_error space_saving \
	drain ring_retry ring_taken tracker_full ring_offset

UNIT_TESTS += test-model

.PHONY: test-model

test-model: $(foreach kind,$(MODEL_KINDS),$(MODEL_TESTS)/$(kind)/run.txt)
	mkdir -p $(MODEL_DIR)
	$(MODEL_PY) -m unittest -v test_model > $(MODEL_DIR)/self_test.log 2>&1 || \
		{ tail -n 40 $(MODEL_DIR)/self_test.log; exit 1; }
	@echo "test-model: PASS"

# run.txt is written last, so a folder without it is incomplete
$(MODEL_TESTS)/%/run.txt: $(MODEL_SRC)
	$(MODEL_PY) dv/model/mdk_gen.py --seed $(MODEL_SEED) --build $(MODEL_PY_BUILD) --test $* \
		--out $(MODEL_TESTS)/$*
