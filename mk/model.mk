MODEL_BUILD ?= build/model
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc

# ring index differences go below zero before the modulo, so values are signed
RUMUR_FLAGS = --threads $(MODEL_THREADS) --deadlock-detection stuck \
  --value-type int16_t --pack-state off --colour off

# each run is a model, its constant settings and the expected result
# (pass, or a string that the counterexample must contain)

model_delivery_normal_SRC = delivery
model_delivery_normal_SET =
model_delivery_normal_EXPECT = pass

model_delivery_write_SRC = delivery
model_delivery_write_SET = WRITE_FAULTS=true DRAINS=0 EARLY_LANDING=false \
  COMPLETION_SLOTS=1 PREFETCH_DEPTH=1 CHECK_CORNER=false
model_delivery_write_EXPECT = pass

model_delivery_landing_SRC = delivery
model_delivery_landing_SET = WRITE_FAULTS=true DRAINS=0 ERROR_EVENTS=false \
  COMPLETION_SLOTS=1 PREFETCH_DEPTH=1 CHECK_CORNER=false
model_delivery_landing_EXPECT = pass

model_delivery_read_SRC = delivery
model_delivery_read_SET = READ_FAULTS=true DRAINS=0 COMPLETION_SLOTS=1 \
  CHECK_CORNER=false
model_delivery_read_EXPECT = pass

model_delivery_no_credit_SRC = delivery
model_delivery_no_credit_SET = COMPLETION_CREDIT=false
model_delivery_no_credit_EXPECT = pass

model_delivery_reserve_SRC = delivery
model_delivery_reserve_SET = EVENT_TAKES_RESERVE=true COMPLETION_CREDIT=false \
  CHECK_DRAIN=false CHECK_CORNER=false
model_delivery_reserve_EXPECT = deadlock

model_delivery_retry_SRC = delivery
model_delivery_retry_SET = COMPLETION_CREDIT=false WRITE_FAULTS=true DRAINS=0 \
  ERROR_EVENTS=false COMPLETION_SLOTS=1 PREFETCH_DEPTH=1 CHECK_DRAIN=false \
  CHECK_CORNER=false
model_delivery_retry_EXPECT = deadlock

model_delivery_refull_SRC = delivery
model_delivery_refull_SET = RETRY_CHECKS_FULL=true WRITE_FAULTS=true DRAINS=0 \
  ERROR_EVENTS=false COMPLETION_SLOTS=1 PREFETCH_DEPTH=1 CHECK_DRAIN=false \
  CHECK_CORNER=false
model_delivery_refull_EXPECT = deadlock

model_commit_schedule_SRC = commit
model_commit_schedule_SET =
model_commit_schedule_EXPECT = pass

model_commit_drain_early_SRC = commit
model_commit_drain_early_SET = DRAIN_FORWARD=1 DRAIN_RESULT=2
model_commit_drain_early_EXPECT = forwarded counter row not ready

model_commit_records_only_SRC = commit
model_commit_records_only_SET = FORWARD_RECORDS_ONLY=true
model_commit_records_only_EXPECT = counter posted more than was counted

model_commit_no_forward_SRC = commit
model_commit_no_forward_SET = FORWARD_CONTEXT=false
model_commit_no_forward_EXPECT = chunk open in exactly one context

model_commit_write_early_SRC = commit
model_commit_write_early_SET = RECORD_WRITE=4
model_commit_write_early_EXPECT = two accesses to a single-port RAM

MODEL_RUNS = delivery_normal delivery_write delivery_landing delivery_read \
  delivery_no_credit delivery_reserve delivery_retry delivery_refull \
  commit_schedule commit_drain_early commit_records_only commit_no_forward \
  commit_write_early

model_sed = $(foreach s,$(model_$(1)_SET),-e 's/^\(  $(word 1,$(subst =, ,$(s))):\).*/\1 $(word 2,$(subst =, ,$(s)));/')

.PHONY: model model-tools $(addprefix model-,$(MODEL_RUNS))

model: $(addprefix model-,$(MODEL_RUNS))

model-tools:
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (apt-get install rumur)"; exit 1; }
	@command -v $(MODEL_CC) >/dev/null || { echo "model: $(MODEL_CC) not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD)

define model_template
model-$(1): model-tools
	@sed -e '' $(call model_sed,$(1)) dv/murphi/$(model_$(1)_SRC).m > $(MODEL_BUILD)/$(1).m
	@for s in $(model_$(1)_SET); do \
	  grep -qx "  $$$${s%%=*}: $$$${s#*=};" $(MODEL_BUILD)/$(1).m || { echo "model $(1): FAIL, no constant for $$$$s"; exit 1; }; \
	done
	@$(RUMUR) $(RUMUR_FLAGS) --output $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m 2> $(MODEL_BUILD)/$(1).rumur.log; \
	rc=$$$$?; cat $(MODEL_BUILD)/$(1).rumur.log; \
	if [ $$$$rc -ne 0 ] || [ -s $(MODEL_BUILD)/$(1).rumur.log ]; then echo "model $(1): FAIL, rumur reported a problem"; exit 1; fi
	@$(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	@start=$$$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; rc=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	states=$$$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(MODEL_BUILD)/$(1).log | tail -n 1); \
	if [ $$$$rc -eq 124 ]; then \
	  echo "model $(1): FAIL, time-out after $(MODEL_TIMEOUT) s"; exit 1; \
	elif [ "$(model_$(1)_EXPECT)" = pass ]; then \
	  if [ $$$$rc -eq 0 ] && [ "$$$${states:-0}" -gt 1 ] && grep -q "No error found" $(MODEL_BUILD)/$(1).log; then \
	    echo "model $(1): pass, $$$$states states, $$$$seconds s"; \
	  else \
	    echo "model $(1): FAIL, see $(MODEL_BUILD)/$(1).log"; exit 1; \
	  fi; \
	elif [ $$$$rc -ne 0 ] && grep -q "$(model_$(1)_EXPECT)" $(MODEL_BUILD)/$(1).log; then \
	  echo "model $(1): counterexample found as expected ($(model_$(1)_EXPECT)), $$$$seconds s"; \
	else \
	  echo "model $(1): FAIL, expected a counterexample ($(model_$(1)_EXPECT))"; exit 1; \
	fi
endef

$(foreach r,$(MODEL_RUNS),$(eval $(call model_template,$(r))))
