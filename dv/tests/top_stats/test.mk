TESTS += top_stats
top_stats_TOP := rqc_top
top_stats_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_stats_MODULE := test_top_stats
top_stats_TIMEOUT := 1800

# Random commits; CI runs a fixed-seed subset, make test-commit-full all
# 2,000 in pieces of COMMIT_PIECE (see run_shards), each with its first
# commit as its seed. A run's captures grow with its length, so pieces of 50
# keep each under 1 GB (a run of 40 commits peaked at 0.66 GB).
TESTS += top_commit
top_commit_TOP := rqc_top
top_commit_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_commit_MODULE := test_top_commit
top_commit_TIMEOUT := $(if $(COMMIT_COUNT),86400,1800)

# The same commits with three-state versions, which also switch the readout
# tones' mode and move their second lines; make test-commit-full STATES=1
# runs all 2,000 of them in the same pieces.
TESTS += top_commit_states
top_commit_states_TOP := rqc_top
top_commit_states_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_commit_states_MODULE := test_top_commit_states
top_commit_states_TIMEOUT := $(if $(COMMIT_COUNT),86400,1800)

# Shot statistics with three-state tones and leakage
TESTS += top_stats_states
top_stats_states_TOP := rqc_top
top_stats_states_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_stats_states_MODULE := test_top_stats_states
top_stats_states_TIMEOUT := 1800

COMMITS_FULL ?= 2000
COMMIT_PIECE ?= 50
STATES ?=
commit_full_test = $(if $(filter 1,$(STATES)),top_commit_states,top_commit)
commit_full_case = $(if $(filter 1,$(STATES)),three_state_commits,random_commits)
.PHONY: test-commit-full
test-commit-full: $(VENV)/.installed
	@$(call run_shards,commit,$(commit_full_test),$(commit_full_case),$(COMMITS_FULL),$(COMMIT_PIECE),COMMIT_COUNT=$$count,SEED=$$first)
