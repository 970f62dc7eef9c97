# Guard alone: slots, release order, hand-over entries and alarm causes. The test is the run of
# the coverage build (dv/coverage/rules.mk), with assertions on.

.PHONY: test-guard
TESTS += test-guard

test-guard: verilator-guard
