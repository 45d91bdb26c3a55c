# patrol scrub tests and the upset campaign, on the top-level simulator
SCRUB_RUNS := scrub_bucket:1 scrub_bucket:2 scrub_pair:1 scrub_context:1 scrub_counter:1 \
	scrub_prefetch:1 scrub_meet:1 scrub_rewrite:1 campaign_replay:3
CAMPAIGN_RUNS := campaign:1 campaign:2 campaign:3 campaign:4 campaign:5 campaign:6 \
	campaign:7 campaign:8

# flagged share in percent and the least number of upsets, over all runs
CAMPAIGN_TARGET := 99.5
CAMPAIGN_MIN_UPSETS := 2000

TOP_TESTS += test-scrub test-campaign

.PHONY: test-scrub test-campaign test-scrub-model

test-scrub-model:
	cd dv/model && PYTHONDONTWRITEBYTECODE=1 python3 -m unittest test_integrity

test-scrub: test-scrub-model $(foreach run,$(SCRUB_RUNS),$(TOP_LOGS)/$(call top_names,$(run)).log)
	@echo "test-scrub: PASS"

# An upset in a write buffer row reaches W with its stored parity, which the
# manager checker's a_w_parity rejects. A burst whose write queue entry failed
# leaves with every strobe low, which the order checker's a_w_data rejects, so
# a run must fail a_w_data exactly as often as the bench saw such beats.
# Campaign runs go on past failed assertions and fail on any other one. The
# ring checker gets no exception, because a ring store upset leaves its entry
# restored.
CAMPAIGN_LOGS := $(foreach run,$(CAMPAIGN_RUNS),$(TOP_LOGS)/$(call top_names,$(run)).log)
CAMPAIGN_ALLOWED := a_w_parity a_w_data
campaign_passed = grep -q "TEST PASSED" $(1) \
	&& ! grep "%Error" $(1) | grep -v $(addprefix -e ,$(CAMPAIGN_ALLOWED)) \
	&& test "$$(grep -c "%Error.*a_w_data" $(1))" = \
		"$$(sed -n "s/^campaign W: \([0-9]*\) beats.*/\1/p" $(1))"

# Campaign runs that fail on the current RTL, each a listed known issue of the
# README. They run and print their state, and their upsets still count.
CAMPAIGN_KNOWN_FAIL :=

$(TOP_LOGS)/campaign-%.log: $(TOP_SIM) $(TOP_DIR)/cases/campaign-%.done
	mkdir -p $(TOP_LOGS)
	$(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+$* +verilator+error+limit+1000000 \
		+verilator+coverage+file+$(TOP_LOGS)/campaign-$*.dat +testdir=$(TOP_CASES)/campaign-$* \
		> $@.run 2>&1; $(call campaign_passed,$@.run) || { \
		tail -n 30 $@.run; \
		echo " $(CAMPAIGN_KNOWN_FAIL) " | grep -q " $* " || exit 1; \
		echo "campaign-$*: known failing run"; }
	mv $@.run $@

# The first upsets of campaign seed 3, up to a tracker address upset in the
# entry of a burst whose data took an earlier upset, run like a campaign folder.
$(TOP_LOGS)/campaign_replay-%.log: $(TOP_SIM) $(TOP_DIR)/cases/campaign_replay-%.done
	mkdir -p $(TOP_LOGS)
	$(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+$* +verilator+error+limit+1000000 \
		+verilator+coverage+file+$(TOP_LOGS)/campaign_replay-$*.dat \
		+testdir=$(TOP_CASES)/campaign_replay-$* > $@.run 2>&1; \
		$(call campaign_passed,$@.run) || { tail -n 30 $@.run; exit 1; }
	mv $@.run $@

# A run fails by itself on a changed record without a flag or a bench
# difference. The flagged share is counted over all runs.

test-campaign: $(CAMPAIGN_LOGS)
	@grep -h -e "^campaign miss" -e "^campaign lost" $(CAMPAIGN_LOGS) || true
	@cat $(CAMPAIGN_LOGS) | awk -v target=$(CAMPAIGN_TARGET) -v least=$(CAMPAIGN_MIN_UPSETS) \
		'/^campaign: / { flagged += $$2; injected += $$4 } \
		/^campaign [a-z]+ +[0-9]+ of/ { ram[$$2] += $$3; of[$$2] += $$5 } \
		END { for (name in ram) printf "%-12s %5d of %5d flagged\n", name, ram[name], of[name]; \
			share = injected ? 100 * flagged / injected : 0; \
			printf "test-campaign: %d of %d upsets flagged (%.2f%%)\n", flagged, injected, share; \
			exit !(injected >= least && share >= target) }' || \
		{ echo "test-campaign: below $(CAMPAIGN_TARGET)% or fewer than $(CAMPAIGN_MIN_UPSETS) upsets"; \
		exit 1; }
	@echo "test-campaign: PASS"
