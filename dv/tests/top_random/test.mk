TESTS += top_random top_random_host
top_random_TOP := rqc_top
top_random_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_random_MODULE := test_top_random
top_random_TIMEOUT := 1800
top_random_host_TOP := rqc_top
top_random_host_FILES := $(top_random_FILES)
top_random_host_MODULE := test_top_random_host
top_random_host_TIMEOUT := 1800

# Random programs with three-state tones, state sets and leakage on the feedlines
TESTS += top_random_states
top_random_states_TOP := rqc_top
top_random_states_FILES := $(top_random_FILES)
top_random_states_MODULE := test_top_random_states
top_random_states_TIMEOUT := 1800

# Long runs outside CI go in pieces, each a run of its own in
# $(BUILD)/long/NAME/shard-N, with at most SHARDS of them at once, and are
# checked together at the end.
SHARDS ?= $(shell nproc)

# $(call run_shards,name,test,test case,total,piece size,environment,make variables)
# Each piece gets $$count items of the total, starting at item $$first (from
# 1), which the environment and variables can use. An empty piece size
# splits the total into SHARDS pieces.
run_shards = rm -rf $(BUILD)/long/$(1); \
	per=$(or $(5),$$(( ($(4) + $(SHARDS) - 1) / $(SHARDS) ))); \
	shard=0; \
	for first in $$(seq 1 $$per $(4)); do \
	  count=$$(( $(4) - first + 1 )); \
	  if [ $$count -gt $$per ]; then count=$$per; fi; \
	  while [ $$(jobs -rp | wc -l) -ge $(SHARDS) ]; do wait -n; done; \
	  echo "$(1) shard $$shard: $$count from $$first"; \
	  env $(6) $(MAKE) --no-print-directory BUILD=$(BUILD)/long/$(1)/shard-$$shard VENV=$(VENV) \
	    TESTCASE=$(3) $(7) $(RUN_PREFIX)$(2) > /dev/null & \
	  shard=$$(( shard + 1 )); \
	done; \
	wait; \
	$(CHECK_RESULTS) $(BUILD)/long/$(1)/shard-*/test/$(2)/$(SIM)

# More random programs: make test-random-long SEEDS=200, and the same seeds
# as three-state cases with RANDOM_STATES=1
SEEDS ?= 200
RANDOM_STATES ?=
.PHONY: test-random-long
test-random-long: $(VENV)/.installed
	@$(call run_shards,random,top_random,random_programs,$(SEEDS),,RANDOM_FIRST_SEED=$$first RANDOM_PROGRAMS=$$count RANDOM_STATES=$(RANDOM_STATES),top_random_TIMEOUT=36000)
