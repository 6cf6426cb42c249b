TESTS += top_random top_random_host
top_random_TOP := rqc_top
top_random_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_random_MODULE := test_top_random
top_random_TIMEOUT := 1800
top_random_host_TOP := rqc_top
top_random_host_FILES := $(top_random_FILES)
top_random_host_MODULE := test_top_random_host
top_random_host_TIMEOUT := 1800

# More random programs outside CI: make test-random-long SEEDS=200
SEEDS ?= 200
.PHONY: test-random-long
test-random-long: export RANDOM_PROGRAMS := $(SEEDS)
test-random-long: TESTCASE := random_programs
test-random-long: top_random_TIMEOUT := 36000
test-random-long: test-top_random
