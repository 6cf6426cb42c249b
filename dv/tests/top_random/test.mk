TESTS += top_random top_random_host
top_random_TOP := rqc_top
top_random_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_random_MODULE := test_top_random
top_random_TIMEOUT := 1800
top_random_host_TOP := rqc_top
top_random_host_FILES := $(top_random_FILES)
top_random_host_MODULE := test_top_random_host
top_random_host_TIMEOUT := 1800

# Long runs outside CI go in SHARDS parallel runs of their own, each in
# $(BUILD)/long/NAME/shard-N, and are checked together at the end.
SHARDS ?= $(shell nproc)

# $(call run_shards,name,test,test case,total,environment,make variables)
# Each shard gets a share of the total as $$count, starting at item $$first
# (from 1), which the environment and variables can use.
run_shards = rm -rf $(BUILD)/long/$(1); \
	per=$$(( ($(4) + $(SHARDS) - 1) / $(SHARDS) )); \
	for shard in $$(seq 0 $$(( $(SHARDS) - 1 ))); do \
	  first=$$(( 1 + shard * per )); \
	  count=$$(( $(4) - shard * per )); \
	  if [ $$count -gt $$per ]; then count=$$per; fi; \
	  if [ $$count -le 0 ]; then break; fi; \
	  echo "$(1) shard $$shard: $$count from $$first"; \
	  env $(5) $(MAKE) --no-print-directory BUILD=$(BUILD)/long/$(1)/shard-$$shard VENV=$(VENV) \
	    TESTCASE=$(3) $(6) $(RUN_PREFIX)$(2) > /dev/null & \
	done; \
	wait; \
	$(CHECK_RESULTS) $(BUILD)/long/$(1)/shard-*/test/$(2)/$(SIM)

# More random programs: make test-random-long SEEDS=200
SEEDS ?= 200
.PHONY: test-random-long
test-random-long: $(VENV)/.installed
	@$(call run_shards,random,top_random,random_programs,$(SEEDS),RANDOM_FIRST_SEED=$$first RANDOM_PROGRAMS=$$count,top_random_TIMEOUT=36000)
